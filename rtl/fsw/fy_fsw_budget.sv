// Refresh settle level of a switch from the waits of its sequence.
module fy_fsw_budget
  import fy_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic             self_refresh_i,     // self-refresh entry, no MRW entries
    // Only the fields of the switch waits are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_t          timing_now_i,       // active table, waits before the clock change
    input  timing_t          timing_next_i,      // target table, waits after it
    /* verilator lint_on UNUSEDSIGNAL */
    input  mrw_table_t       mrw_i,
    input  logic       [4:0] settle_i,           // REFCFG.SETTLE
    // Window checks only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             hold_i,             // refresh hold of the sequence
    input  logic             in_self_refresh_i,
    input  logic             sre_taken_i,
    input  logic             resume_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             done_o,
    output logic       [4:0] level_o,
    output logic             refused_o           // waits past the settle bound
);

  `include "fy_assert.svh"

  localparam int unsigned SumW = 16;
  localparam int unsigned CountW = 4;
  localparam int unsigned PhaseAllow = 3;  // sequence cycles per phase
  localparam logic [CountW-1:0] CountCap = '1;
  localparam logic [CountW:0] IntervalsMax = 14;
  localparam logic signed [6:0] Headroom = 7'sd6;
  localparam logic signed [6:0] LevelMin = -7'sd8;
  localparam logic signed [6:0] LevelMax = 7'sd6;

  typedef enum logic [1:0] {
    B_IDLE = 2'd0,
    B_SUM  = 2'd1,
    B_DIV  = 2'd2,
    B_DONE = 2'd3
  } budget_state_e;

  budget_state_e                 state_q;
  budget_state_e                 state_d;
  logic          [MRW_IDX_W-1:0] index_q;
  logic          [MRW_IDX_W-1:0] index_d;
  logic          [     SumW-1:0] before_q;
  logic          [     SumW-1:0] before_d;
  logic          [     SumW-1:0] after_q;
  logic          [     SumW-1:0] after_d;
  logic          [     SumW-1:0] before_rest_q;
  logic          [     SumW-1:0] before_rest_d;
  logic          [     SumW-1:0] after_rest_q;
  logic          [     SumW-1:0] after_rest_d;
  logic          [   CountW-1:0] before_count_q;
  logic          [   CountW-1:0] before_count_d;
  logic          [   CountW-1:0] after_count_q;
  logic          [   CountW-1:0] after_count_d;
  logic          [          4:0] level_q;
  logic          [          4:0] level_d;

  // A wait of 0 acts as 1.
  function automatic logic [TIMER_W-1:0] wait_of(input logic [TIMER_W-1:0] value);
    return (value == '0) ? TIMER_W'(1) : value;
  endfunction

  // ENTRY STEP
  // Each valid entry adds its delay, tMRW and tMRD at the set point it runs at.
  logic [  SumW-1:0] step_before;
  logic [  SumW-1:0] step_after;
  logic [  SumW-1:0] entry_before;
  logic [  SumW-1:0] entry_after;
  logic [REFI_W-1:0] interval_now;
  logic [REFI_W-1:0] interval_next;

  assign step_before = SumW'(wait_of(timing_now_i.t_mrw)) + SumW'(wait_of(timing_now_i.t_mrd));
  assign step_after = SumW'(wait_of(timing_next_i.t_mrw)) + SumW'(wait_of(timing_next_i.t_mrd));
  assign entry_before = (mrw_i[index_q].valid && !mrw_i[index_q].after && !self_refresh_i)
      ? SumW'(mrw_i[index_q].delay) + step_before : '0;
  assign entry_after = (mrw_i[index_q].valid && mrw_i[index_q].after && !self_refresh_i)
      ? SumW'(mrw_i[index_q].delay) + step_after : '0;
  assign interval_now = (timing_now_i.t_refipb == '0) ? REFI_W'(1) : timing_now_i.t_refipb;
  assign interval_next = (timing_next_i.t_refipb == '0) ? REFI_W'(1) : timing_next_i.t_refipb;

  // FIRST WAIT
  // The last refresh of the settle, the last column command or a PDX can
  // hold back the PREAB or the SRE, so the longest of those waits opens the
  // window.
  localparam int unsigned FirstWaits = 7;

  logic [FirstWaits-1:0][TIMER_W-1:0] first_waits;
  logic [   TIMER_W-1:0]              first_wait;

  assign first_waits = {
    timing_now_i.t_rfcab,
    timing_now_i.t_rfcpb,
    timing_now_i.t_pbr2pbr,
    timing_now_i.t_ras,
    timing_now_i.t_rtp,
    timing_now_i.t_wr,
    timing_now_i.t_xp
  };

  always_comb begin
    first_wait = TIMER_W'(1);
    for (int i = 0; i < FirstWaits; i++) begin
      if (first_waits[i] > first_wait) begin
        first_wait = first_waits[i];
      end
    end
  end

  // LEVEL
  logic signed [6:0] headroom;
  logic signed [6:0] settle;
  logic signed [6:0] lower;

  assign headroom = Headroom - 7'(before_count_q) - 7'(after_count_q);
  assign settle = 7'(signed'(settle_i));
  assign lower = (settle < headroom) ? settle : headroom;

  always_comb begin
    level_d = level_q;
    if (state_q == B_DIV) begin
      if (lower < LevelMin) begin
        level_d = 5'(LevelMin);
      end else if (lower > LevelMax) begin
        level_d = 5'(LevelMax);
      end else begin
        level_d = 5'(lower);
      end
    end
  end

  // SEQUENCE
  // Intervals are counted by repeated subtraction, one per cycle, and the
  // count stops at its cap because any cap past 14 intervals is unsupported.
  logic before_busy;
  logic after_busy;

  assign before_busy = (before_rest_q != '0) && (before_count_q != CountCap);
  assign after_busy  = (after_rest_q != '0) && (after_count_q != CountCap);

  always_comb begin
    state_d        = state_q;
    index_d        = index_q;
    before_d       = before_q;
    after_d        = after_q;
    before_rest_d  = before_rest_q;
    after_rest_d   = after_rest_q;
    before_count_d = before_count_q;
    after_count_d  = after_count_q;

    unique case (state_q)
      B_IDLE, B_DONE: begin
        if (start_i) begin
          index_d = '0;
          before_d = SumW'(first_wait) + SumW'(wait_of(timing_now_i.t_rp)) + SumW'(PhaseAllow);
          after_d = SumW'(wait_of(timing_next_i.t_xsr)) + SumW'(PhaseAllow);
          before_count_d = '0;
          after_count_d = '0;
          state_d = B_SUM;
        end
      end

      B_SUM: begin
        before_d = before_q + entry_before;
        after_d  = after_q + entry_after;
        index_d  = index_q + 1'b1;
        if (index_q == MRW_IDX_W'(MRW_ENTRIES - 1)) begin
          before_rest_d = before_d;
          after_rest_d  = after_d;
          state_d       = B_DIV;
        end
      end

      B_DIV: begin
        if (before_busy) begin
          before_rest_d  = (before_rest_q > SumW'(interval_now)) ?
              before_rest_q - SumW'(interval_now) : '0;
          before_count_d = before_count_q + 1'b1;
        end
        if (after_busy) begin
          after_rest_d  = (after_rest_q > SumW'(interval_next)) ?
              after_rest_q - SumW'(interval_next) : '0;
          after_count_d = after_count_q + 1'b1;
        end
        if (!before_busy && !after_busy) begin
          state_d = B_DONE;
        end
      end

      default: state_d = B_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= B_IDLE;
      index_q        <= '0;
      before_q       <= '0;
      after_q        <= '0;
      before_rest_q  <= '0;
      after_rest_q   <= '0;
      before_count_q <= '0;
      after_count_q  <= '0;
      level_q        <= '0;
    end else begin
      state_q        <= state_d;
      index_q        <= index_d;
      before_q       <= before_d;
      after_q        <= after_d;
      before_rest_q  <= before_rest_d;
      after_rest_q   <= after_rest_d;
      before_count_q <= before_count_d;
      after_count_q  <= after_count_d;
      level_q        <= level_d;
    end
  end

  // BOUND
  // A count stopped at its cap is past the bound on its own.
  logic [CountW:0] intervals;

  assign intervals = {1'b0, before_count_q} + {1'b0, after_count_q};

  assign done_o    = (state_q == B_DONE) && !start_i;
  assign level_o   = level_q;
  assign refused_o = intervals > IntervalsMax;

`ifndef SYNTHESIS
  // WINDOW CHECKS
  // Cycles of the refresh hold outside self-refresh. The window before the
  // clock change runs from the cycle that ends the settle to the SRE, and the
  // one after it from the SRX to the second cycle after admission opens, the
  // first in which a refresh can be issued.
  logic [SumW-1:0] hold_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_cycles_q <= '0;
    end else if (!hold_i || in_self_refresh_i) begin
      hold_cycles_q <= '0;
    end else if (hold_cycles_q != '1) begin
      hold_cycles_q <= hold_cycles_q + 1'b1;
    end
  end

  `FY_ASSERT(a_before_within_budget,
             sre_taken_i |-> (SumW + 1)'(hold_cycles_q) + (SumW + 1)'(2) <= (SumW + 1)'(before_q),
             clk_i, rst_ni)
  `FY_ASSERT(a_after_within_budget,
             resume_i |-> (SumW + 1)'(hold_cycles_q) + (SumW + 1)'(4) <= (SumW + 1)'(after_q),
             clk_i, rst_ni)
`endif

  // ASSERTIONS
  `FY_ASSERT(a_level_range,
             (state_q == B_DONE) |-> (signed'(level_q) >= -5'sd8) && (signed'(level_q) <= 5'sd6),
             clk_i, rst_ni)
  `FY_ASSERT(a_div_ends, (state_q == B_DIV) |-> ##[0:16] (state_q != B_DIV), clk_i, rst_ni)
  `FY_ASSERT(a_refused_capped, (state_q == B_DONE) && (before_count_q == CountCap) |-> refused_o,
             clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_outputs_known, {done_o, level_o, refused_o}, clk_i, rst_ni)

endmodule
