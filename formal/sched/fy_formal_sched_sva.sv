// Concurrent form of the scheduler timing properties, bound into the formal harness.
module fy_formal_sched_sva
  import fy_pkg::*;
#(
    parameter int unsigned TRACKED   = 2,
    parameter int unsigned FAW_DEPTH = 4
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 hold_i,
    input logic                                 col_valid_o,
    input timing_t                              timing,
    input logic    [  TRACKED-1:0][ BANK_W-1:0] tracked,
    input logic                                 act_any,
    input logic                                 rd_any,
    input logic                                 wr_any,
    input logic    [  TRACKED-1:0]              act,
    input logic    [  TRACKED-1:0]              pre,
    input logic    [  TRACKED-1:0]              close,
    input logic    [  TRACKED-1:0]              col,
    input logic    [  TRACKED-1:0]              open_q,
    input logic    [  TRACKED-1:0][TIMER_W-1:0] since_act_q,
    input logic    [  TRACKED-1:0][TIMER_W-1:0] since_close_q,
    input logic    [  TRACKED-1:0][TIMER_W-1:0] since_rd_q,
    input logic    [  TRACKED-1:0][TIMER_W-1:0] since_wr_q,
    input logic    [  TRACKED-1:0][TIMER_W-1:0] since_col_q,
    input logic    [  TIMER_W-1:0]              since_act_any_q,
    input logic    [  TIMER_W-1:0]              since_rd_any_q,
    input logic    [  TIMER_W-1:0]              since_wr_any_q,
    input logic    [FAW_DEPTH-1:0][TIMER_W-1:0] faw_q
);

  `include "fy_assert.svh"

  function automatic logic [TIMER_W-1:0] at_least_one(input logic [TIMER_W-1:0] value);
    return (value == '0) ? TIMER_W'(1) : value;
  endfunction

  // BANK RULES
  for (genvar k = 0; k < TRACKED; k++) begin : g_bank
    `FY_ASSERT(a_act_closed, act[k] |-> !open_q[k], clk_i, rst_ni)
    `FY_ASSERT(a_act_trp, act[k] |-> since_close_q[k] >= at_least_one(timing.t_rp), clk_i, rst_ni)
    `FY_ASSERT(a_col_open, col[k] |-> open_q[k], clk_i, rst_ni)
    `FY_ASSERT(a_col_trcd, col[k] |-> since_act_q[k] >= at_least_one(timing.t_rcd), clk_i, rst_ni)
    `FY_ASSERT(a_pre_open, pre[k] |-> open_q[k], clk_i, rst_ni)
    `FY_ASSERT(a_pre_tras, close[k] && open_q[k] |-> since_act_q[k] >= at_least_one(timing.t_ras),
               clk_i, rst_ni)
    `FY_ASSERT(a_pre_trtp, close[k] && open_q[k] |-> since_rd_q[k] >= at_least_one(timing.t_rtp),
               clk_i, rst_ni)
    `FY_ASSERT(a_pre_twr, close[k] && open_q[k] |-> since_wr_q[k] >= at_least_one(timing.t_wr),
               clk_i, rst_ni)

    for (genvar j = 0; j < TRACKED; j++) begin : g_from
      logic same_group;

      assign same_group = tracked[j][BANK_W-1-:BG_W] == tracked[k][BANK_W-1-:BG_W];

      `FY_ASSERT(
          a_col_tccd,
          col[k] |-> since_col_q[j] >= at_least_one(same_group ? timing.t_ccd_l : timing.t_ccd_s),
          clk_i, rst_ni)
    end
  end

  // CHANNEL RULES
  `FY_ASSERT(a_act_tracked, act_any |-> act != '0, clk_i, rst_ni)
  `FY_ASSERT(a_act_trrd, act_any |-> since_act_any_q >= at_least_one(timing.t_rrd), clk_i, rst_ni)
  `FY_ASSERT(a_act_tfaw, act_any |-> faw_q[FAW_DEPTH-1] >= at_least_one(timing.t_faw), clk_i,
             rst_ni)
  `FY_ASSERT(a_rd_twtr, rd_any |-> since_wr_any_q >= at_least_one(timing.t_wtr), clk_i, rst_ni)
  `FY_ASSERT(a_wr_trtw, wr_any |-> since_rd_any_q >= at_least_one(timing.t_rtw), clk_i, rst_ni)

  // HOLD
  `FY_ASSERT(a_hold_no_column, hold_i |-> !col_valid_o, clk_i, rst_ni)

endmodule

bind fy_formal_sched fy_formal_sched_sva #(
    .TRACKED  (TrackedBanks),
    .FAW_DEPTH(FawDepth)
) u_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .hold_i         (hold_i),
    .col_valid_o    (col_valid_o),
    .timing         (timing),
    .tracked        (tracked),
    .act_any        (act_any),
    .rd_any         (rd_any),
    .wr_any         (wr_any),
    .act            (act),
    .pre            (pre),
    .close          (close),
    .col            (col),
    .open_q         (open_q),
    .since_act_q    (since_act_q),
    .since_close_q  (since_close_q),
    .since_rd_q     (since_rd_q),
    .since_wr_q     (since_wr_q),
    .since_col_q    (since_col_q),
    .since_act_any_q(since_act_any_q),
    .since_rd_any_q (since_rd_any_q),
    .since_wr_any_q (since_wr_any_q),
    .faw_q          (faw_q)
);
