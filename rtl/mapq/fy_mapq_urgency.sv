// Deadline countdown, queue wait and urgency inheritance of the command queue.
module fy_mapq_urgency
  import fy_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [DEADLINE_W-1:0]            urgent_thresh_i,
    input  logic [          15:0]            queue_wait_i,
    input  logic [     DEPTH-1:0]            valid_i,
    input  logic [     DEPTH-1:0]            leave_i,
    input  logic                             alloc_valid_i,
    input  logic [     DEPTH-1:0]            alloc_onehot_i,
    input  logic                             adm_write_i,
    input  logic [DEADLINE_W-1:0]            adm_deadline_i,
    input  logic                             adm_rt_budget_i,  // real-time port within budget
    input  logic [     DEPTH-1:0][DEPTH-1:0] dep_i,            // [i][j]: i waits on j
    output logic [     DEPTH-1:0]            urgent_o,
    output logic [     DEPTH-1:0]            forcing_o
);

  `include "fy_assert.svh"

  localparam int unsigned PhaseWidth = $clog2(DEADLINE_TICK);
  localparam int unsigned WaitWidth = 16;

  logic [DEPTH-1:0] alloc;

  assign alloc = alloc_valid_i ? alloc_onehot_i : '0;

  // DEADLINE TICK
  // Each entry remembers the phase of a free-running counter at admission and
  // counts one unit whenever the phase comes round again.
  logic [PhaseWidth-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + PhaseWidth'(1);
    end
  end

  // PER-ENTRY COUNTERS
  logic [DEPTH-1:0]                 has_deadline_q;
  logic [DEPTH-1:0]                 rt_budget_q;
  logic [DEPTH-1:0][PhaseWidth-1:0] entry_phase_q;
  logic [DEPTH-1:0][DEADLINE_W-1:0] remaining_q;
  logic [DEPTH-1:0]                 has_wait_q;
  logic [DEPTH-1:0][ WaitWidth-1:0] wait_left_q;
  logic [DEPTH-1:0]                 own_urgent;
  logic [DEPTH-1:0]                 own_forcing;

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic tick;

    assign tick = valid_i[i] && (entry_phase_q[i] == phase_q) && (remaining_q[i] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        has_deadline_q[i] <= 1'b0;
        rt_budget_q[i]    <= 1'b0;
        entry_phase_q[i]  <= '0;
        remaining_q[i]    <= '0;
        has_wait_q[i]     <= 1'b0;
        wait_left_q[i]    <= '0;
      end else if (alloc[i]) begin
        has_deadline_q[i] <= adm_deadline_i != '0;
        rt_budget_q[i]    <= adm_rt_budget_i;
        entry_phase_q[i]  <= phase_q;
        remaining_q[i]    <= adm_deadline_i;
        has_wait_q[i]     <= !adm_write_i && (queue_wait_i != '0);
        wait_left_q[i]    <= queue_wait_i - WaitWidth'(1);
      end else begin
        if (tick) begin
          remaining_q[i] <= remaining_q[i] - DEADLINE_W'(1);
        end
        if (valid_i[i] && (wait_left_q[i] != '0)) begin
          wait_left_q[i] <= wait_left_q[i] - WaitWidth'(1);
        end
      end
    end

    assign own_forcing[i] = rt_budget_q[i] || (has_wait_q[i] && (wait_left_q[i] == '0));
    assign own_urgent[i] = own_forcing[i] ||
        (has_deadline_q[i] && (remaining_q[i] < urgent_thresh_i));
  end

  // URGENCY
  // An entry inherits urgency from every urgent entry that waits on it, one
  // level of the dependency graph per cycle. Forcing urgency comes from the
  // real-time budget and the queue wait alone and is inherited on its own, so
  // a deadline never lets an entry close a row that holds other entries' hits.
  logic [DEPTH-1:0] urgent_q;
  logic [DEPTH-1:0] urgent_d;
  logic [DEPTH-1:0] forcing_q;
  logic [DEPTH-1:0] forcing_d;
  logic [DEPTH-1:0] inherited;
  logic [DEPTH-1:0] inherited_forcing;
  logic             adm_urgent;

  assign adm_urgent = adm_rt_budget_i ||
      ((adm_deadline_i != '0) && (adm_deadline_i < urgent_thresh_i));

  always_comb begin
    inherited = '0;
    inherited_forcing = '0;
    for (int i = 0; i < DEPTH; i++) begin
      for (int k = 0; k < DEPTH; k++) begin
        inherited[i] |= urgent_q[k] && dep_i[k][i];
        inherited_forcing[i] |= forcing_q[k] && dep_i[k][i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if (alloc[i]) begin
        urgent_d[i]  = adm_urgent;
        forcing_d[i] = adm_rt_budget_i;
      end else begin
        urgent_d[i]  = valid_i[i] && !leave_i[i] && (own_urgent[i] || inherited[i]);
        forcing_d[i] = valid_i[i] && !leave_i[i] && (own_forcing[i] || inherited_forcing[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_q  <= '0;
      forcing_q <= '0;
    end else begin
      urgent_q  <= urgent_d;
      forcing_q <= forcing_d;
    end
  end

  assign urgent_o  = urgent_q;
  assign forcing_o = forcing_q;

  // ASSERTIONS
  `FY_ASSERT(a_urgent_valid, (urgent_q & ~valid_i) == '0, clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_urgent_known, urgent_o, clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_forcing_known, forcing_o, clk_i, rst_ni)
  `FY_ASSERT(a_forcing_urgent, (forcing_q & ~urgent_q) == '0, clk_i, rst_ni)
  `FY_ASSERT(a_rt_budget_urgent, (valid_i & rt_budget_q & ~urgent_q) == '0, clk_i, rst_ni)
  `FY_ASSERT(a_rt_budget_forcing, (valid_i & rt_budget_q & ~forcing_q) == '0, clk_i, rst_ni)

  for (genvar i = 0; i < DEPTH; i++) begin : g_alloc_assert
    `FY_ASSERT(a_rt_budget_urgent_at_alloc, alloc[i] && adm_rt_budget_i |=> urgent_q[i], clk_i,
               rst_ni)
  end

  // COVER POINTS
  `FY_COVER(c_urgency_inherited, (valid_i & inherited & ~own_urgent) != '0, clk_i, rst_ni)
  `FY_COVER(c_deadline_not_forcing, (urgent_q & ~forcing_q) != '0, clk_i, rst_ni)
  `FY_COVER(c_forcing_inherited, (valid_i & inherited_forcing & ~own_forcing) != '0, clk_i,
            rst_ni)

endmodule
