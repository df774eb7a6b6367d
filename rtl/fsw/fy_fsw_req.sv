// Software commands, error step-downs and the self-refresh idle count.
module fy_fsw_req
  import fy_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Only the fields of the requests are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_cfg_t                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         sw_cmd_valid_i,
    input  sw_cmd_t                      sw_cmd_i,
    input  logic      [NUM_CHANNELS-1:0] step_down_i,
    input  logic      [NUM_CHANNELS-1:0] q_empty_i,
    input  logic      [NUM_CHANNELS-1:0] inflight_i,
    input  logic                         ports_idle_i,
    // SEQUENCER STATE
    input  logic                         seq_idle_i,
    input  logic                         channels_active_i,  // no power-down pending
    input  logic                         ready_i,            // initialization done
    input  logic                         sr_mode_i,
    input  logic                         sr_exit_busy_i,     // SRX being issued
    input  logic      [        SP_W-1:0] cur_sp_i,
    input  logic      [        SP_W-1:0] cur_sp_next_i,
    // REQUESTS
    output logic                         cancel_o,
    output logic                         sr_exit_o,
    output logic                         step_go_o,
    output logic                         sw_go_o,
    output logic                         sr_go_o,
    output logic      [        SP_W-1:0] step_target_o,
    output sw_cmd_t                      sw_cmd_o,
    output logic                         step_pending_o,
    output logic                         sw_pending_o,
    output logic                         pending_next_o,     // switch or step-down next cycle
    output logic                         want_action_o,
    output logic                         sw_cmd_refused_o,
    output logic                         step_down_o
);

  `include "fy_assert.svh"

  logic               sw_valid_q;
  logic               sw_valid_d;
  sw_cmd_t            sw_q;
  sw_cmd_t            sw_d;
  logic               step_q;
  logic               step_d;
  logic    [SP_W-1:0] step_sp_q;  // one below the set point of the request
  logic    [SP_W-1:0] step_sp_d;
  logic    [    23:0] sr_count_q;
  logic    [    23:0] sr_count_d;

  // COMMAND SELECTION
  logic               step_reached;
  logic               step_go;
  logic               sw_go;
  logic               sr_go;
  logic               want_action;
  logic               idle_all;
  logic    [SP_W-1:0] step_target;

  assign idle_all = (&q_empty_i) && !(|inflight_i) && ports_idle_i;

  assign step_target = step_sp_q;
  assign cancel_o = sw_cmd_valid_i && (sw_cmd_i.op == SW_NONE);
  assign want_action = (step_q && !step_reached) || sw_valid_q
      || ((cfg_i.sr_idle != '0) && (sr_count_q >= cfg_i.sr_idle));

  // A step-down goes ahead of a software switch to a higher rate. A switch to its
  // target or lower is served instead, and one that reaches the target while it
  // waits drops it. The target is set at the request, not from the later rate.
  // Channels leave power-down before any sequence starts.
  assign step_reached = cur_sp_i >= step_sp_q;

  always_comb begin
    step_go = 1'b0;
    sw_go   = 1'b0;
    sr_go   = 1'b0;
    if (seq_idle_i && channels_active_i) begin
      if (step_q && !(sw_valid_q && (sw_q.op == SW_SWITCH) && (sw_q.sp >= step_target))) begin
        step_go = !step_reached;
      end else if (sw_valid_q) begin
        sw_go = 1'b1;
      end else if (want_action) begin
        sr_go = 1'b1;
      end
    end
  end

  // REQUEST STATE
  always_comb begin
    sw_valid_d       = sw_valid_q;
    sw_d             = sw_q;
    step_d           = step_q;
    step_sp_d        = step_sp_q;
    sr_count_d       = '0;
    sr_exit_o        = 1'b0;
    sw_cmd_refused_o = 1'b0;

    if (seq_idle_i) begin
      if (idle_all && (sr_count_q < cfg_i.sr_idle)) begin
        sr_count_d = sr_count_q + 1'b1;
      end else if (idle_all) begin
        sr_count_d = sr_count_q;
      end
      if (step_q && (step_reached || sw_go)) begin
        step_d = 1'b0;
      end
      if (step_go) begin
        step_d = 1'b0;
      end
      if (sw_go) begin
        sw_valid_d = 1'b0;
      end
    end

    if (cancel_o) begin
      sw_valid_d = 1'b0;
      step_d     = 1'b0;
    end else if (sw_cmd_valid_i && (sw_cmd_i.op == SW_SR_EXIT)) begin
      if (sr_mode_i && !sr_exit_busy_i) begin
        sr_exit_o = 1'b1;
      end else begin
        sw_cmd_refused_o = 1'b1;
      end
    end else if (sw_cmd_valid_i) begin
      if (!ready_i || (sw_valid_q && !sw_go) || (sr_mode_i && (sw_cmd_i.op == SW_SR_ENTER))
          || ((sw_cmd_i.op == SW_SWITCH) && (sw_cmd_i.sp >= SP_W'(NUM_SP)))) begin
        sw_cmd_refused_o = 1'b1;
      end else begin
        sw_valid_d = 1'b1;
        sw_d       = sw_cmd_i;
      end
    end

    if (ready_i && cfg_i.auto_step_down && (|step_down_i) && (cur_sp_i != SP2)) begin
      step_d    = 1'b1;
      step_sp_d = cur_sp_i + 1'b1;
    end
    if (cur_sp_next_i == SP2) begin
      step_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_valid_q <= 1'b0;
      sw_q       <= '0;
      step_q     <= 1'b0;
      step_sp_q  <= SP0;
      sr_count_q <= '0;
    end else begin
      sw_valid_q <= sw_valid_d;
      sw_q       <= sw_d;
      step_q     <= step_d;
      step_sp_q  <= step_sp_d;
      sr_count_q <= sr_count_d;
    end
  end

  // OUTPUTS
  assign step_go_o      = step_go;
  assign sw_go_o        = sw_go;
  assign sr_go_o        = sr_go;
  assign step_target_o  = step_target;
  assign sw_cmd_o       = sw_q;
  assign step_pending_o = step_q;
  assign sw_pending_o   = sw_valid_q;
  assign pending_next_o = step_d || sw_valid_d;
  assign want_action_o  = want_action;
  assign step_down_o    = |step_down_i;

  // ASSERTIONS
  `FY_ASSERT(a_one_go, $onehot0({step_go, sw_go, sr_go}), clk_i, rst_ni)
  `FY_ASSERT(a_go_when_idle, (step_go || sw_go || sr_go) |-> seq_idle_i && channels_active_i,
             clk_i, rst_ni)
  `FY_ASSERT(a_step_above_floor, step_q |-> cur_sp_i != SP2, clk_i, rst_ni)
  `FY_ASSERT(a_step_one_down, step_go |-> cur_sp_i < step_sp_q, clk_i, rst_ni)
  `FY_ASSERT(a_sw_go_pending, sw_go |-> sw_valid_q, clk_i, rst_ni)

endmodule
