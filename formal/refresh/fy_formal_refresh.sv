// Formal harness for the refresh credit and the per-bank refresh interval.
module fy_formal_refresh
  import fy_pkg::*;
#(
    parameter int unsigned NUM_BANKS_P = 2,
    parameter int unsigned SERVE_BOUND = 2,  // cycles to serve urgent, zero leaves the scheduler free
    parameter bit AGE_CHECK = 1'b0  // check the bound in absolute time directly
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  timing_t              timing_i,
    input  logic                 enable_i,
    input  logic                 done_i,
    input  logic                 refab_done_i,
    input  logic    [       4:0] settle_level_i,
    input  logic                 settle_i,
    input  logic                 hold_i,
    input  logic                 self_refresh_i,
    output logic                 pending_o,
    output logic                 urgent_o,
    output logic                 pullin_o,
    output logic    [BANK_W-1:0] bank_o,
    output logic                 all_o,
    output logic                 settled_o
);

  // Intervals are kept short and are at least one service time long, so an
  // urgent request is served before the next interval ends.
  localparam int unsigned RefiMin = 3;
  localparam int unsigned RefiMax = 6;

  // Time is counted in sixtieths of an interval, so a change of set point
  // inside self-refresh keeps the count in absolute time.
  localparam int unsigned TimeUnit = 60;
  localparam int unsigned BoundIntervals = NUM_BANKS_P + 2 * REF_CREDIT_MAX + 1;
  localparam int unsigned AgeW = 12;
  localparam logic [AgeW-1:0] AgeBound = AgeW'(BoundIntervals * TimeUnit);
  localparam int unsigned TickBound = NUM_BANKS_P + 2 * REF_CREDIT_MAX;
  localparam logic signed [4:0] CreditMax = 5'(REF_CREDIT_MAX);
  localparam logic signed [4:0] CreditMin = -5'(REF_CREDIT_MAX);

  function automatic logic [AgeW-1:0] time_step(input logic [REFI_W-1:0] refi);
    unique case (refi)
      REFI_W'(3): return AgeW'(20);
      REFI_W'(4): return AgeW'(15);
      REFI_W'(5): return AgeW'(12);
      default:    return AgeW'(10);
    endcase
  endfunction

  fy_refresh #(
      .NUM_BANKS_P(NUM_BANKS_P)
  ) u_refresh (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .timing_i      (timing_i),
      .enable_i      (enable_i),
      .pending_o     (pending_o),
      .urgent_o      (urgent_o),
      .pullin_o      (pullin_o),
      .bank_o        (bank_o),
      .all_o         (all_o),
      .done_i        (done_i),
      .refab_done_i  (refab_done_i),
      .settle_level_i(settle_level_i),
      .settle_i      (settle_i),
      .hold_i        (hold_i),
      .settled_o     (settled_o),
      .self_refresh_i(self_refresh_i)
  );

  logic signed [4:0] credit;
  logic signed [6:0] credit_sum;
  logic              tick;
  logic              interval_end;

  assign credit       = u_refresh.credit_q;
  assign credit_sum   = u_refresh.credit_sum;
  assign tick         = u_refresh.tick;
  assign interval_end = u_refresh.tick || u_refresh.round_up;

  // ENVIRONMENT STATE
  logic              init_q = 1'b1;
  logic              enabled_q;
  logic              self_refresh_q;
  logic              settle_q;
  logic              settled_seen_q;
  logic [       4:0] settle_level_q;
  logic [REFI_W-1:0] refi_q;
  logic [       7:0] urgent_wait_q;
  logic              refreshed;

  assign refreshed = done_i || refab_done_i;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
    refi_q <= timing_i.t_refipb;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q      <= 1'b0;
      self_refresh_q <= 1'b0;
      settle_q       <= 1'b0;
      settled_seen_q <= 1'b0;
      settle_level_q <= '0;
      urgent_wait_q  <= '0;
    end else begin
      enabled_q      <= enable_i;
      self_refresh_q <= self_refresh_i;
      settle_q       <= settle_i;
      settle_level_q <= settle_level_i;
      settled_seen_q <= settle_i && !self_refresh_i && (settled_seen_q || settled_o);
      urgent_wait_q  <= (urgent_o && !refreshed) ? urgent_wait_q + 1'b1 : '0;
    end
  end

  // INTERVALS PER BANK
  // A bank sees at most TickBound interval ends between two refreshes, and
  // an interval lasts at most tREFIpb cycles outside self-refresh. Together
  // they bound the time between refreshes by TickBound + 1 intervals.
  logic [NUM_BANKS_P-1:0][5:0] ticks_q;
  logic [     REFI_W-1:0]      gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticks_q <= '0;
      gap_q   <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS_P; b++) begin
        if (!enabled_q) begin
          ticks_q[b] <= '0;
        end else if (refab_done_i || (done_i && (bank_o == BANK_W'(b)))) begin
          ticks_q[b] <= 6'(interval_end);
        end else if (interval_end && (ticks_q[b] != '1)) begin
          ticks_q[b] <= ticks_q[b] + 1'b1;
        end
      end
      if (!enabled_q || interval_end) begin
        gap_q <= '0;
      end else if (!self_refresh_i && (gap_q != '1)) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // BANK AGES
  logic [NUM_BANKS_P-1:0][AgeW-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS_P; b++) begin
        if (!enabled_q || refab_done_i || (done_i && (bank_o == BANK_W'(b)))) begin
          age_q[b] <= '0;
        end else if (!self_refresh_i && (age_q[b] <= AgeBound)) begin
          age_q[b] <= age_q[b] + time_step(timing_i.t_refipb);
        end
      end
    end
  end

  // INPUT CONSTRAINTS
  always @(posedge clk_i) begin
    if (init_q) begin
      assume (!rst_ni);
    end

    if (SERVE_BOUND != 0) begin
      // interval length, changed only inside self-refresh
      assume ((timing_i.t_refipb >= REFI_W'(RefiMin)) && (timing_i.t_refipb <= REFI_W'(RefiMax)));
      if (!init_q && !self_refresh_i) begin
        assume (timing_i.t_refipb == refi_q);
      end

      // scheduler
      assume (!(done_i && refab_done_i));
      if (self_refresh_i) begin
        assume (!refreshed);
      end
      if (done_i) begin
        assume (pullin_o);
      end
      if (rst_ni && urgent_o && (urgent_wait_q >= 8'(SERVE_BOUND - 1))) begin
        assume (refreshed);
      end

      // sequencer: settle, hold the level, enter self-refresh and drop the settle
      if (self_refresh_i) begin
        assume (!settle_i);
      end
      if (settle_q && settle_i) begin
        assume (settle_level_i == settle_level_q);
      end
      if (self_refresh_i && !self_refresh_q) begin
        assume (settle_q && settled_seen_q);
      end

      // A hold window may come at any time outside a settle. Its length
      // against the level is the switch rule, which is not modelled, so
      // self-refresh is still entered straight from the settle.
      assume (!(hold_i && settle_i));
    end
  end

  // PROPERTIES
  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_credit_range : assert ((credit >= CreditMin) && (credit <= CreditMax));
      if (enabled_q && !self_refresh_i && (credit == CreditMax)) begin
        a_urgent_at_top : assert (urgent_o);
      end
      if (hold_i && !(credit == CreditMax)) begin
        a_hold_quiet : assert (!pending_o && !pullin_o && !all_o);
      end
      if (SERVE_BOUND != 0) begin
        if (enabled_q) begin
          a_no_lost_interval : assert (credit_sum <= 7'(CreditMax));
        end
        if (enabled_q && !self_refresh_i) begin
          a_interval_length : assert (interval_end || (gap_q < timing_i.t_refipb));
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS_P; b++) begin : g_bank_check
    always @(posedge clk_i) begin
      if (rst_ni && (SERVE_BOUND != 0)) begin
        a_bank_ticks : assert (ticks_q[b] <= 6'(TickBound));
        if (AGE_CHECK) begin
          a_bank_interval : assert (age_q[b] <= AgeBound);
        end
      end
    end
  end

endmodule
