// Power-down entry and exit of one channel.
module fy_fsw_pd
  import fy_pkg::*;
  import fy_fsw_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            enable_i,        // sequencer idle, power-down allowed
    input  logic            leave_i,         // sequencer needs the channel
    input  logic            idle_i,          // queue empty, no read in flight, ports idle
    input  logic            banks_closed_i,  // every bank closed and ready
    input  logic            ref_due_i,       // refresh pending on this channel
    input  logic     [15:0] pd_idle_i,       // cycles, zero never
    output logic            inj_valid_o,
    output phy_cmd_t        inj_cmd_o,
    input  logic            inj_ready_i,
    output logic            down_o,          // device in power-down
    output logic            active_o         // no power-down command pending or in effect
);

  `include "fy_assert.svh"

  pd_state_e        state_q;
  pd_state_e        state_d;
  logic      [15:0] idle_count_q;
  logic      [15:0] idle_count_d;
  logic             closed_q;  // banks seen closed in this idle stretch
  logic             closed_d;
  logic             stay;
  logic             reached;
  logic             close_due;

  // IDLE COUNT
  // A refresh neither restarts nor stops the count, so the channel goes back
  // into power-down as soon as a due refresh has been issued. Banks seen
  // closed stay closed while the channel is idle, because only a request
  // opens one, so a pulled-in refresh still running does not hold back the
  // entry.
  assign stay = enable_i && !leave_i && idle_i && (pd_idle_i != '0);
  assign reached = idle_count_q >= pd_idle_i - 1'b1;
  assign close_due = !banks_closed_i && !closed_q && (idle_count_q >= (pd_idle_i >> 1));

  always_comb begin
    idle_count_d = '0;
    if (stay) begin
      idle_count_d = (idle_count_q == '1) ? idle_count_q : idle_count_q + 1'b1;
    end
  end

  assign closed_d = stay && (closed_q || banks_closed_i || ((state_q == PD_CLOSE) && inj_ready_i));

  // STATE
  // Pull-ins only go to closed banks, so banks left open with no queued work
  // are closed half-way through the idle time to let their refreshes in.
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      PD_ACTIVE: begin
        if (stay && close_due) begin
          state_d = PD_CLOSE;
        end else if (stay && reached && (closed_q || banks_closed_i) && !ref_due_i) begin
          state_d = PD_ENTER;
        end
      end
      PD_CLOSE: begin
        if (inj_ready_i || !stay) begin
          state_d = PD_ACTIVE;
        end
      end
      PD_ENTER: begin
        if (inj_ready_i) begin
          state_d = PD_DOWN;
        end
      end
      PD_DOWN: begin
        if (!stay || ref_due_i) begin
          state_d = PD_EXIT;
        end
      end
      PD_EXIT: begin
        if (inj_ready_i) begin
          state_d = PD_ACTIVE;
        end
      end
      default: state_d = PD_ACTIVE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= PD_ACTIVE;
      idle_count_q <= '0;
      closed_q     <= 1'b0;
    end else begin
      state_q      <= state_d;
      idle_count_q <= idle_count_d;
      closed_q     <= closed_d;
    end
  end

  // OUTPUTS
  always_comb begin
    inj_cmd_o = '0;
    unique case (state_q)
      PD_CLOSE: inj_cmd_o.cmd = CMD_PREAB;
      PD_EXIT:  inj_cmd_o.cmd = CMD_PDX;
      default:  inj_cmd_o.cmd = CMD_PDE;
    endcase
  end

  assign inj_valid_o = (state_q == PD_ENTER) || (state_q == PD_EXIT) || (state_q == PD_CLOSE);
  assign down_o      = (state_q == PD_DOWN) || (state_q == PD_EXIT);
  assign active_o    = (state_q == PD_ACTIVE);

  // ASSERTIONS
  `FY_ASSERT(a_enter_when_enabled, !enable_i && active_o |=> !down_o, clk_i, rst_ni)
  `FY_ASSERT(a_ready_with_valid, inj_ready_i |-> inj_valid_o, clk_i, rst_ni)
  `FY_ASSERT(a_enter_to_down, state_q == PD_ENTER && inj_ready_i |=> down_o, clk_i, rst_ni)
  `FY_ASSERT(a_no_entry_refresh_due, active_o && ref_due_i |=> state_q != PD_ENTER, clk_i, rst_ni)
  `FY_ASSERT(a_entry_banks_closed,
             active_o && !banks_closed_i && !closed_q |=> state_q != PD_ENTER, clk_i, rst_ni)
  `FY_ASSERT(a_refresh_due_exits, state_q == PD_DOWN && ref_due_i |=> state_q == PD_EXIT, clk_i,
             rst_ni)
  `FY_ASSERT(a_exit_held, state_q == PD_EXIT && !inj_ready_i |=> state_q == PD_EXIT, clk_i, rst_ni)
  `FY_ASSERT(a_one_close,
             state_q == PD_CLOSE && inj_ready_i |=> state_q == PD_ACTIVE && (closed_q || !stay),
             clk_i, rst_ni)
  `FY_ASSERT(a_count_runs_while_idle, $past(stay) && ($past(idle_count_q)
                                      != '1) |-> idle_count_q == $past(idle_count_q) + 1'b1, clk_i,
             rst_ni)

endmodule
