// Concurrent form of the refresh properties, bound into the formal harness.
module fy_formal_refresh_sva #(
    parameter int unsigned NUM_BANKS_P = 2,
    parameter int unsigned SERVE_BOUND = 2,
    parameter int unsigned TICK_BOUND  = 18,
    parameter int unsigned AGE_BOUND   = 1140,
    parameter int unsigned REFI_W      = 12
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic signed [            4:0]       credit,
    input logic signed [            6:0]       credit_sum,
    input logic                                enabled_q,
    input logic                                self_refresh_i,
    input logic                                urgent_o,
    input logic                                interval_end,
    input logic        [     REFI_W-1:0]       gap_q,
    input logic        [     REFI_W-1:0]       refi,
    input logic        [NUM_BANKS_P-1:0][ 5:0] ticks_q,
    input logic        [NUM_BANKS_P-1:0][11:0] age_q
);

  `include "fy_assert.svh"

  localparam logic signed [4:0] CreditMax = 5'sd8;
  localparam logic signed [4:0] CreditMin = -5'sd8;

  `FY_ASSERT(a_credit_range, (credit >= CreditMin) && (credit <= CreditMax), clk_i, rst_ni)
  `FY_ASSERT(a_urgent_at_top, enabled_q && !self_refresh_i && (credit == CreditMax) |-> urgent_o,
             clk_i, rst_ni)

  if (SERVE_BOUND != 0) begin : g_served
    `FY_ASSERT(a_no_lost_interval, enabled_q |-> credit_sum <= 7'(CreditMax), clk_i, rst_ni)
    `FY_ASSERT(a_interval_length, enabled_q && !self_refresh_i && !interval_end |-> gap_q < refi,
               clk_i, rst_ni)

    for (genvar b = 0; b < NUM_BANKS_P; b++) begin : g_bank
      `FY_ASSERT(a_bank_ticks, ticks_q[b] <= 6'(TICK_BOUND), clk_i, rst_ni)
      `FY_ASSERT(a_bank_interval, age_q[b] <= 12'(AGE_BOUND), clk_i, rst_ni)
    end
  end

endmodule

bind fy_formal_refresh fy_formal_refresh_sva #(
    .NUM_BANKS_P(NUM_BANKS_P),
    .SERVE_BOUND(SERVE_BOUND),
    .TICK_BOUND (TickBound),
    .AGE_BOUND  (int'(AgeBound)),
    .REFI_W     (REFI_W)
) u_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .credit        (credit),
    .credit_sum    (credit_sum),
    .enabled_q     (enabled_q),
    .self_refresh_i(self_refresh_i),
    .urgent_o      (urgent_o),
    .interval_end  (interval_end),
    .gap_q         (gap_q),
    .refi          (timing_i.t_refipb),
    .ticks_q       (ticks_q),
    .age_q         (age_q)
);
