// Open-row state and per-bank timers of one DRAM bank.
module fy_sched_bank
  import fy_pkg::*;
  import fy_sched_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // The table is shared, and a bank uses only its own parameters.
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_t                       timing_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [     IDLE_W-1:0] idle_close_i,
    // COMMANDS ON THIS BANK
    input  logic                          act_i,
    input  logic        [      ROW_W-1:0] act_row_i,
    input  logic                          pre_i,
    input  logic                          reserve_i,
    input  logic        [      ROW_W-1:0] reserve_row_i,
    input  logic        [QUEUE_IDX_W-1:0] reserve_idx_i,
    input  logic                          rd_i,
    input  logic                          wr_i,
    input  logic                          refpb_i,
    input  logic                          preab_i,
    // STATE
    output sched_bank_t                   state_o
);

  `include "fy_assert.svh"

  logic                   open_q;
  logic [      ROW_W-1:0] row_q;
  logic [    TIMER_W-1:0] act_count_q;
  logic [    TIMER_W-1:0] col_count_q;
  logic [    TIMER_W-1:0] pre_count_q;
  logic [   STREAK_W-1:0] streak_q;
  logic [     IDLE_W-1:0] idle_count_q;
  logic                   reserved_q;
  logic [      ROW_W-1:0] reserved_row_q;

  logic                   close;
  logic [    TIMER_W-1:0] act_load;
  logic [    TIMER_W-1:0] col_load;
  logic [    TIMER_W-1:0] pre_load;

  logic [QUEUE_IDX_W-1:0] reserved_idx_q;

  assign close = pre_i || preab_i;

  // TIMER LOADS
  always_comb begin
    act_load = '0;
    if (close) begin
      act_load = timer_load(timing_i.t_rp);
    end
    if (refpb_i) begin
      act_load = timer_load(timing_i.t_rfcpb);
    end

    col_load = '0;
    if (act_i) begin
      col_load = timer_load(timing_i.t_rcd);
    end

    // Stage-one winners lag a row command by two cycles, so a PRE after an
    // ACT waits for fresh winners even when tRAS is shorter. A stale miss
    // winner would close the row again before its hits are seen.
    pre_load = '0;
    if (act_i) begin
      pre_load = timer_load(timing_i.t_ras);
      if (pre_load < TIMER_W'(ACT_TO_PRE_MIN - 1)) begin
        pre_load = TIMER_W'(ACT_TO_PRE_MIN - 1);
      end
    end else if (rd_i) begin
      pre_load = timer_load(timing_i.t_rtp);
    end else if (wr_i) begin
      pre_load = timer_load(timing_i.t_wr);
    end
  end

  // STATE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= 1'b0;
      row_q          <= '0;
      act_count_q    <= '0;
      col_count_q    <= '0;
      pre_count_q    <= '0;
      streak_q       <= '0;
      idle_count_q   <= '0;
      reserved_q     <= 1'b0;
      reserved_row_q <= '0;
      reserved_idx_q <= '0;
    end else begin
      act_count_q <= timer_next(act_count_q, act_load);
      col_count_q <= timer_next(col_count_q, col_load);
      pre_count_q <= timer_next(pre_count_q, pre_load);

      if (act_i) begin
        open_q <= 1'b1;
        row_q  <= act_row_i;
      end else if (close) begin
        open_q <= 1'b0;
      end

      if (act_i) begin
        streak_q <= '0;
      end else if ((rd_i || wr_i) && (streak_q != '1)) begin
        streak_q <= streak_q + 1'b1;
      end

      if (act_i || rd_i || wr_i || !open_q) begin
        idle_count_q <= '0;
      end else if (idle_count_q != '1) begin
        idle_count_q <= idle_count_q + 1'b1;
      end

      if (act_i || preab_i) begin
        reserved_q <= 1'b0;
      end else if (pre_i && reserve_i) begin
        reserved_q     <= 1'b1;
        reserved_row_q <= reserve_row_i;
        reserved_idx_q <= reserve_idx_i;
      end
    end
  end

  // STATE OUTPUT
  always_comb begin
    state_o              = '0;
    state_o.open         = open_q;
    state_o.row          = row_q;
    state_o.act_ready    = (act_count_q == '0);
    state_o.col_ready    = (col_count_q == '0);
    state_o.pre_ready    = (pre_count_q == '0);
    state_o.streak       = streak_q;
    state_o.idle         = open_q && (idle_close_i != '0) && (idle_count_q >= idle_close_i);
    state_o.reserved     = reserved_q;
    state_o.reserved_row = reserved_row_q;
    state_o.reserved_idx = reserved_idx_q;
  end

  // ASSERTIONS
  `FY_ASSERT(a_act_closed, act_i |-> !open_q && (act_count_q == '0), clk_i, rst_ni)
  `FY_ASSERT(a_col_open, (rd_i || wr_i) |-> open_q && (col_count_q == '0), clk_i, rst_ni)
  `FY_ASSERT(a_pre_open, pre_i |-> open_q && (pre_count_q == '0), clk_i, rst_ni)
  `FY_ASSERT(a_refpb_closed, refpb_i |-> !open_q && (act_count_q == '0), clk_i, rst_ni)
  `FY_ASSERT(a_one_row_command, $onehot0({act_i, pre_i, refpb_i, preab_i}), clk_i, rst_ni)
  `FY_ASSERT(a_reserved_closed, reserved_q |-> !open_q, clk_i, rst_ni)
  `FY_ASSERT(a_no_column_with_row, (rd_i || wr_i) |-> !(act_i || pre_i || refpb_i || preab_i),
             clk_i, rst_ni)

endmodule
