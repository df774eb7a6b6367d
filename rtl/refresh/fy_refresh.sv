// Per-bank refresh timer and credit for one channel.
module fy_refresh
  import fy_pkg::*;
#(
    parameter int unsigned NUM_BANKS_P = NUM_BANKS
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Only tREFIpb is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_t              timing_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 enable_i,
    // SCHEDULER
    output logic                 pending_o,
    output logic                 urgent_o,
    output logic                 pullin_o,
    output logic    [BANK_W-1:0] bank_o,
    output logic                 all_o,
    input  logic                 done_i,
    input  logic                 refab_done_i,
    // SEQUENCER
    input  logic    [       4:0] settle_level_i,
    input  logic                 settle_i,
    input  logic                 hold_i,          // settled, until admission opens
    output logic                 settled_o,
    input  logic                 self_refresh_i
);

  `include "fy_assert.svh"

  localparam int unsigned BankPtrW = (NUM_BANKS_P > 1) ? $clog2(NUM_BANKS_P) : 1;
  localparam int unsigned CreditW = 5;
  localparam int unsigned SumW = 7;
  localparam logic signed [CreditW-1:0] CreditMax = CreditW'(REF_CREDIT_MAX);
  localparam logic signed [CreditW-1:0] CreditMin = -CreditW'(REF_CREDIT_MAX);

  // The settle level is capped two below the top, so one interval that ends
  // between the settle and SRE and the rounded-up interval after SRX still
  // leave the credit at or under the top.
  localparam logic signed [CreditW-1:0] SettleMax = CreditMax - CreditW'(2);

  // Settling asks for REFab only from this many REFpb owed, because fewer
  // REFpb finish sooner than one tRFCab.
  localparam logic signed [CreditW:0] RefabExcess = 3;

  typedef logic signed [CreditW-1:0] credit_t;

  // REGISTERED INPUTS
  logic                 enable_q;
  logic                 self_refresh_q;
  logic    [REFI_W-1:0] reload_q;
  logic    [REFI_W-1:0] reload_d;
  credit_t              level_q;
  credit_t              level_d;
  credit_t              level_in;

  assign reload_d = (timing_i.t_refipb == '0) ? '0 : timing_i.t_refipb - REFI_W'(1);
  assign level_in = credit_t'(settle_level_i);

  always_comb begin
    level_d = level_in;
    if (level_in < CreditMin) begin
      level_d = CreditMin;
    end else if (level_in > SettleMax) begin
      level_d = SettleMax;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= 1'b0;
      self_refresh_q <= 1'b0;
      reload_q       <= '0;
      level_q        <= '0;
    end else begin
      enable_q       <= enable_i;
      self_refresh_q <= self_refresh_i;
      reload_q       <= reload_d;
      level_q        <= level_d;
    end
  end

  // INTERVAL COUNTER
  // The first cycle after self-refresh starts a fresh interval at the new
  // rate. A partial interval left before entry counts as a whole one.
  logic              counting;
  logic              sr_exit;
  logic              tick;
  logic              round_up;
  logic [REFI_W-1:0] remain_q;
  logic [REFI_W-1:0] remain_d;
  logic [REFI_W-1:0] remain_now;
  logic              started_q;
  logic              started_d;

  assign counting = enable_q && !self_refresh_i;
  assign sr_exit = counting && self_refresh_q;
  assign remain_now = sr_exit ? reload_q : remain_q;
  assign tick = counting && (remain_now == '0);
  assign round_up = sr_exit && started_q;

  always_comb begin
    remain_d  = remain_q;
    started_d = started_q;
    if (!enable_q) begin
      remain_d  = reload_d;
      started_d = 1'b0;
    end else if (counting) begin
      remain_d  = tick ? reload_q : remain_now - REFI_W'(1);
      started_d = !tick;
    end
  end

  // CREDIT
  credit_t                    credit_q;
  credit_t                    credit_d;
  logic signed [    SumW-1:0] credit_sum;
  logic        [BankPtrW-1:0] bank_q;
  logic        [BankPtrW-1:0] bank_d;
  logic                       refpb;
  logic                       refab;

  assign refpb = enable_q && done_i;
  assign refab = enable_q && refab_done_i;

  always_comb begin
    credit_sum = SumW'(credit_q) + SumW'(tick) + SumW'(round_up) - SumW'(refpb);
    if (refab) begin
      credit_sum -= SumW'(NUM_BANKS_P);
    end
    if (!enable_q) begin
      credit_d = '0;
    end else if (credit_sum > SumW'(CreditMax)) begin
      credit_d = CreditMax;
    end else if (credit_sum < SumW'(CreditMin)) begin
      credit_d = CreditMin;
    end else begin
      credit_d = credit_t'(credit_sum);
    end
  end

  always_comb begin
    bank_d = bank_q;
    if (!enable_q) begin
      bank_d = '0;
    end else if (refpb) begin
      bank_d = (bank_q == BankPtrW'(NUM_BANKS_P - 1)) ? '0 : bank_q + BankPtrW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q  <= '0;
      started_q <= 1'b0;
      credit_q  <= '0;
      bank_q    <= '0;
    end else begin
      remain_q  <= remain_d;
      started_q <= started_d;
      credit_q  <= credit_d;
      bank_q    <= bank_d;
    end
  end

  // REQUESTS
  // While settling, every refresh above the level is marked urgent, so the
  // scheduler closes a bank that a held queue would otherwise keep open.
  // Once settled, a refresh goes out only at the postpone limit, so none
  // falls between the MRW entries of the switch.
  logic                    active;
  logic                    at_limit;
  logic                    above_level;
  logic signed [CreditW:0] excess;

  assign active = enable_q && !self_refresh_i;
  assign at_limit = credit_q == CreditMax;
  assign excess = (CreditW + 1)'(credit_q) - (CreditW + 1)'(level_q);
  assign above_level = settle_i && !hold_i && (excess > 0);

  assign pending_o = active && (hold_i ? at_limit : ((credit_q > 0) || above_level));
  assign urgent_o = active && (at_limit || above_level);
  assign pullin_o = active && (!hold_i || at_limit) && (credit_q > CreditMin);
  assign all_o = active && above_level && (excess >= RefabExcess);
  assign bank_o = BANK_W'(bank_q);
  assign settled_o = settle_i && (!enable_q || !above_level);

  // ASSERTIONS
  `FY_ASSERT(a_credit_range, (credit_q >= CreditMin) && (credit_q <= CreditMax), clk_i, rst_ni)
  `FY_ASSERT(a_no_postpone_past_max, !(tick && (credit_q == CreditMax) && !refpb && !refab), clk_i,
             rst_ni)
  `FY_ASSERT(a_refpb_allowed, refpb |-> pullin_o, clk_i, rst_ni)
  `FY_ASSERT(a_hold_at_limit, hold_i && (refpb || refab) |-> credit_q == CreditMax, clk_i, rst_ni)
  `FY_ASSERT(a_one_refresh, !(done_i && refab_done_i), clk_i, rst_ni)
  `FY_ASSERT(a_no_refresh_in_sr, !(self_refresh_i && (done_i || refab_done_i)), clk_i, rst_ni)

  if ((NUM_BANKS_P & (NUM_BANKS_P - 1)) != 0) begin : g_bank_range
    `FY_ASSERT(a_bank_range, bank_q <= BankPtrW'(NUM_BANKS_P - 1), clk_i, rst_ni)
  end

  `FY_ASSERT_KNOWN(a_outputs_known, {pending_o, urgent_o, pullin_o, all_o, bank_o, settled_o},
                   clk_i, rst_ni)

  // COVER POINTS
  `FY_COVER(c_credit_at_max, credit_q == CreditMax, clk_i, rst_ni)
  `FY_COVER(c_credit_at_min, credit_q == CreditMin, clk_i, rst_ni)

endmodule
