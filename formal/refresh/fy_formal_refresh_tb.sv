// Random-stimulus run of the refresh formal harness with its concurrent properties bound in.
module fy_formal_refresh_tb;
  import fy_pkg::*;

  localparam int unsigned NUM_BANKS_P = 2;
  localparam int unsigned SERVE_BOUND = 2;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  timing_t              timing;
  logic                 enable;
  logic                 done;
  logic                 refab_done;
  logic    [       4:0] settle_level;
  logic                 settle;
  logic                 hold;
  logic                 self_refresh;
  logic                 pending;
  logic                 urgent;
  logic                 pullin;
  logic    [BANK_W-1:0] bank;
  logic                 all;
  logic                 settled;

  fy_formal_refresh #(
      .NUM_BANKS_P(NUM_BANKS_P),
      .SERVE_BOUND(SERVE_BOUND),
      .AGE_CHECK  (1'b1)
  ) u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .timing_i      (timing),
      .enable_i      (enable),
      .done_i        (done),
      .refab_done_i  (refab_done),
      .settle_level_i(settle_level),
      .settle_i      (settle),
      .hold_i        (hold),
      .self_refresh_i(self_refresh),
      .pending_o     (pending),
      .urgent_o      (urgent),
      .pullin_o      (pullin),
      .bank_o        (bank),
      .all_o         (all),
      .settled_o     (settled)
  );

  // SCHEDULER AND SEQUENCER MODEL
  // Urgent requests are served within the service bound, others now and
  // then. Self-refresh follows a settle, and may bring a new interval length.
  int unsigned run_cycles;
  int unsigned sr_left;
  int unsigned hold_settled;
  int unsigned hold_left;
  int unsigned count_hold;
  int unsigned count_refpb;
  int unsigned count_refab;
  int unsigned count_sr;
  int unsigned count_urgent;

  // The sequencer inputs are set first, and the refresh commands then
  // answer the requests of the same cycle.
  always @(posedge clk) begin
    #1;
    done       = 1'b0;
    refab_done = 1'b0;
    if (!rst_n) begin
      settle       = 1'b0;
      hold         = 1'b0;
      hold_left    = 0;
      self_refresh = 1'b0;
      sr_left      = 0;
    end else if (self_refresh) begin
      if (sr_left == 0) begin
        self_refresh = 1'b0;
        hold         = 1'b1;
        hold_left    = $urandom_range(0, 60);
        count_hold++;
      end else begin
        sr_left--;
        if ($urandom_range(0, 99) < 10) begin
          timing.t_refipb = REFI_W'($urandom_range(3, 6));
        end
      end
    end else begin
      // settle, then self-refresh once the last cycle saw the level, and a
      // hold window after it
      if (hold) begin
        if (hold_left == 0) hold = 1'b0;
        else hold_left--;
      end else if (!settle && ($urandom_range(0, 999) < 8)) begin
        settle       = 1'b1;
        settle_level = 5'($urandom_range(0, 15) - 8);
        hold_settled = $urandom_range(0, 6);
      end else if (settle && u_harness.settled_seen_q) begin
        if (hold_settled == 0) begin
          settle       = 1'b0;
          self_refresh = 1'b1;
          sr_left      = $urandom_range(0, 30);
          count_sr++;
        end else begin
          hold_settled--;
        end
      end
    end

    #1;
    if (rst_n && !self_refresh) begin
      if (urgent && ((u_harness.urgent_wait_q >= 8'(SERVE_BOUND - 1)) || ($urandom_range(
              0, 99
          ) < 50))) begin
        if (pullin && ($urandom_range(0, 99) < 90)) begin
          done = 1'b1;
          count_refpb++;
        end else begin
          refab_done = 1'b1;
          count_refab++;
        end
        count_urgent++;
      end else if (all && ($urandom_range(0, 99) < 30)) begin
        refab_done = 1'b1;
        count_refab++;
      end else if (pending && ($urandom_range(0, 99) < 15)) begin
        done = 1'b1;
        count_refpb++;
      end else if (pullin && ($urandom_range(0, 99) < 3)) begin
        done = 1'b1;
        count_refpb++;
      end
    end
  end

  // RUN
  initial begin
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 20000;
    end
    count_refpb     = 0;
    count_refab     = 0;
    count_sr        = 0;
    count_hold      = 0;
    count_urgent    = 0;
    timing          = '0;
    timing.t_refipb = REFI_W'($urandom_range(3, 6));
    enable          = 1'b0;
    settle_level    = '0;
    rst_n           = 1'b0;
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;
    repeat (5) @(posedge clk);
    #3 enable = 1'b1;

    // A refresh disable and a reset in mid-traffic.
    for (int unsigned c = 0; c < run_cycles; c++) begin
      @(posedge clk);
      if (c == run_cycles / 3) begin
        #3 enable = 1'b0;
        repeat (20) @(posedge clk);
        #3 enable = 1'b1;
      end
      if (c == 2 * run_cycles / 3) begin
        rst_n = 1'b0;
        repeat (2) @(posedge clk);
        rst_n = 1'b1;
      end
    end

    $display("refreshes: REFpb %0d REFab %0d urgent %0d, self-refresh %0d, hold windows %0d",
             count_refpb, count_refab, count_urgent, count_sr, count_hold);
    if ((count_refpb == 0) || (count_refab == 0) || (count_urgent == 0) || (count_sr == 0) ||
        (count_hold == 0)) begin
      $display("TEST FAILED: a refresh case never appeared");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
