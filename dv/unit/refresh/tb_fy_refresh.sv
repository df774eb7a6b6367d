// Unit testbench for the refresh timer and credit with a behavioural scheduler.
`timescale 1ps / 1ps

module tb_fy_refresh;
  import fy_pkg::*;

  // PARAMETERS
  parameter int unsigned NUM_BANKS_P = NUM_BANKS;

  localparam int unsigned Period = 3200;
  localparam int unsigned DriveDelay = 200;
  localparam int unsigned SampleDelay = Period - 200;
  localparam int CreditLimit = REF_CREDIT_MAX;
  localparam int SettleTop = CreditLimit - 2;
  localparam int unsigned DeadlineIntervals = 33;
  localparam int unsigned SettleTimeout = 1200;  // cycles from settle to settled, 16 REFpb
  localparam int unsigned MaxErrors = 20;

  typedef enum int unsigned {
    PHASE_NORMAL,
    PHASE_SETTLE,
    PHASE_SELF_REFRESH,
    PHASE_AFTER
  } phase_e;

  // SET POINTS
  // Absolute time is counted in SP0 cycles, so an SP2 cycle lasts four.
  int unsigned sp_refi[3] = '{78, 39, 19};
  int unsigned sp_rfcpb[3] = '{29, 15, 8};
  int unsigned sp_rfcab[3] = '{68, 34, 17};
  int unsigned sp_period[3] = '{1, 2, 4};

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(Period / 2) clk = ~clk;

  // DUT
  timing_t              timing;
  logic                 enable;
  logic                 pending;
  logic                 urgent;
  logic                 pullin;
  logic    [BANK_W-1:0] bank;
  logic                 all;
  logic                 done;
  logic                 refab_done;
  logic    [       4:0] settle_level;
  logic                 settle;
  logic                 hold;
  logic                 settled;
  logic                 self_refresh;

  fy_refresh #(
      .NUM_BANKS_P(NUM_BANKS_P)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .timing_i      (timing),
      .enable_i      (enable),
      .pending_o     (pending),
      .urgent_o      (urgent),
      .pullin_o      (pullin),
      .bank_o        (bank),
      .all_o         (all),
      .done_i        (done),
      .refab_done_i  (refab_done),
      .settle_level_i(settle_level),
      .settle_i      (settle),
      .hold_i        (hold),
      .settled_o     (settled),
      .self_refresh_i(self_refresh)
  );

  // SETTINGS
  string       test_name = "random";
  int unsigned cycles = 200000;
  int unsigned reset_permille = 0;
  int unsigned enable_permille = 0;
  int unsigned pending_percent = 10;  // chance per cycle to serve a pending refresh
  int unsigned pullin_percent = 2;
  int unsigned refab_percent = 30;
  int unsigned urgent_delay_max = 6;
  bit          fixed_mood = 1'b0;
  int unsigned hold_max = 80;  // cycles of one hold window, before or after self-refresh
  bit          rule_level = 1'b1;  // settle level from the switch rule, windows supported
  bit          with_self_refresh = 1'b1;

  // ERRORS
  int unsigned errors = 0;
  int unsigned cycle = 0;

  function automatic void error(input string message);
    errors++;
    if (errors <= MaxErrors) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // MODEL STATE
  bit              in_reset = 1'b1;
  int              credit;
  int unsigned     elapsed;  // counted cycles of the current interval
  int unsigned     model_bank;
  bit              enable_q;
  bit              self_refresh_q;
  int              level_q;
  int unsigned     sp = 0;
  int unsigned     refi_q;  // tREFIpb as registered by the design

  // SCHEDULER STATE
  int unsigned     busy = 0;  // cycles until the next refresh may go
  int              urgent_wait = -1;

  // DEADLINES
  longint unsigned now = 0;  // SP0 cycles outside self-refresh
  longint unsigned last_refresh                                       [NUM_BANKS_P];
  bit              deadline_armed = 1'b0;
  longint unsigned worst_gap = 0;
  longint unsigned worst_limit = 0;

  // STATISTICS
  int unsigned     refpb_count = 0;
  int unsigned     refab_count = 0;
  int unsigned     pulled_in = 0;  // REFpb with no credit owed
  int unsigned     urgent_refreshes = 0;
  int unsigned     settles = 0;
  int unsigned     settles_by_refab = 0;
  int unsigned     self_refreshes = 0;
  int unsigned     sp_changes = 0;
  int unsigned     resets_done = 0;
  int unsigned     enable_drops = 0;
  int              credit_min = 0;
  int              credit_max = 0;
  int unsigned     round_ups = 0;
  int unsigned     hold_cycles = 0;
  int unsigned     hold_at_limit = 0;  // REFpb given in a hold window

  function automatic void arm_deadlines();
    for (int b = 0; b < NUM_BANKS_P; b++) last_refresh[b] = now;
    deadline_armed = 1'b1;
  endfunction

  function automatic void model_reset();
    credit = 0;
    elapsed = 0;
    model_bank = 0;
    enable_q = 1'b0;
    self_refresh_q = 1'b0;
    level_q = 0;
    refi_q = 0;
    busy = 0;
    urgent_wait = -1;
    deadline_armed = 1'b0;
  endfunction

  function automatic int clamp_level(input logic [4:0] raw);
    int value;
    value = int'($signed(raw));
    if (value < -CreditLimit) value = -CreditLimit;
    if (value > SettleTop) value = SettleTop;
    return value;
  endfunction

  // SCHEDULER
  // Serves what the unit asks for with random delays, the way the channel
  // scheduler would with busy banks. An urgent refresh goes within a few
  // cycles, far inside one interval.
  function automatic void schedule();
    done = 1'b0;
    refab_done = 1'b0;
    if (busy > 0) begin
      busy--;
      return;
    end
    if (!pullin && !all) begin
      urgent_wait = -1;
      return;
    end
    if (all && $urandom_range(99) < refab_percent) begin
      refab_done = 1'b1;
      busy = sp_rfcab[sp];
    end else if (urgent) begin
      if (urgent_wait < 0) urgent_wait = $urandom_range(urgent_delay_max);
      if (urgent_wait == 0) begin
        done = 1'b1;
        urgent_refreshes++;
      end else begin
        urgent_wait--;
      end
    end else if (pending && $urandom_range(99) < pending_percent) begin
      done = 1'b1;
    end else if (pullin && !pending && $urandom_range(99) < pullin_percent) begin
      done = 1'b1;
      pulled_in++;
    end
    if (done) begin
      busy = sp_rfcpb[sp];
      urgent_wait = -1;
    end
  endfunction

  // CHECK AND MODEL UPDATE
  function automatic void check_cycle();
    bit              active;
    bit              above;
    bit              counting;
    bit              exit_sr;
    bit              tick;
    bit              round_up;
    int              sum;
    longint unsigned limit;

    if (in_reset) begin
      if (pending || urgent || all || pullin) error("refresh request during reset");
      return;
    end

    // expected outputs
    // In a hold window a refresh is asked for only at the postpone limit.
    active = enable_q && !self_refresh;
    above  = settle && !hold && (credit > level_q);
    if (pending !== (active && (hold ? credit >= CreditLimit : (credit > 0 || above)))) begin
      error($sformatf("pending %0b with credit %0d, hold %0b", pending, credit, hold));
    end
    if (urgent !== (active && (credit >= CreditLimit || above))) begin
      error($sformatf("urgent %0b with credit %0d", urgent, credit));
    end
    if (pullin !== (active && (!hold || credit >= CreditLimit) && credit > -CreditLimit)) begin
      error($sformatf("pull-in %0b with credit %0d, hold %0b", pullin, credit, hold));
    end
    if (all !== (active && above && (credit - level_q >= 3))) begin
      error($sformatf("REFab request %0b with credit %0d, level %0d", all, credit, level_q));
    end
    if (settled !== (settle && (!enable_q || !above))) begin
      error($sformatf("settled %0b with credit %0d, level %0d", settled, credit, level_q));
    end
    if (int'(bank) != model_bank) error($sformatf("bank %0d, expected %0d", bank, model_bank));

    schedule();
    if (hold && active) hold_cycles++;
    if (hold && done) begin
      hold_at_limit++;
      if (credit != CreditLimit) error($sformatf("REFpb in a hold window with credit %0d", credit));
    end

    // deadlines in absolute time
    if (enable_q && deadline_armed) begin
      if (done) last_refresh[bank] = now;
      if (refab_done) begin
        for (int b = 0; b < NUM_BANKS_P; b++) last_refresh[b] = now;
      end
      limit = longint'(DeadlineIntervals) * sp_refi[sp] * sp_period[sp];
      for (int b = 0; b < NUM_BANKS_P; b++) begin
        if (now - last_refresh[b] > worst_gap) begin
          worst_gap   = now - last_refresh[b];
          worst_limit = limit;
        end
        if (now - last_refresh[b] > limit) begin
          error($sformatf(
                "bank %0d not refreshed for %0d SP0 cycles, limit %0d",
                b,
                now - last_refresh[b],
                limit
                ));
          last_refresh[b] = now;
        end
      end
    end
    if (!self_refresh) now += longint'(sp_period[sp]);

    // interval counter
    counting = enable_q && !self_refresh;
    exit_sr  = counting && self_refresh_q;
    round_up = exit_sr && (elapsed != 0);
    if (exit_sr) elapsed = 0;
    tick = 1'b0;
    if (counting) begin
      elapsed++;
      if (elapsed >= ((refi_q == 0) ? 1 : refi_q)) begin
        tick = 1'b1;
        elapsed = 0;
      end
    end
    if (round_up) round_ups++;

    // credit
    sum = credit + int'(tick) + int'(round_up);
    if (enable_q && done) begin
      sum -= 1;
      refpb_count++;
      model_bank = (model_bank + 1) % NUM_BANKS_P;
    end
    if (enable_q && refab_done) begin
      sum -= NUM_BANKS_P;
      refab_count++;
      if (settle) settles_by_refab++;
      if (sum < -CreditLimit) sum = -CreditLimit;
    end
    if (sum > CreditLimit) error($sformatf("credit would reach %0d", sum));
    if (sum < -CreditLimit) error($sformatf("credit would reach %0d", sum));
    credit = (sum > CreditLimit) ? CreditLimit : (sum < -CreditLimit) ? -CreditLimit : sum;
    if (credit < credit_min) credit_min = credit;
    if (credit > credit_max) credit_max = credit;
    if (!enable_q) begin
      credit = 0;
      elapsed = 0;
      model_bank = 0;
    end

    // registered inputs
    if (enable && !enable_q) arm_deadlines();
    if (!enable) deadline_armed = 1'b0;
    enable_q = enable;
    self_refresh_q = self_refresh;
    level_q = clamp_level(settle_level);
    refi_q = 32'(timing.t_refipb);
  endfunction

  // SEQUENCER
  phase_e      phase = PHASE_NORMAL;
  int unsigned phase_left = 0;
  int unsigned settle_time = 0;
  bit          settle_done = 1'b0;
  int unsigned next_sp = 0;
  int unsigned before_len = 0;
  int unsigned after_len = 0;

  localparam int unsigned HoldEdge = 4;  // window cycles around the drawn lengths

  function automatic int unsigned intervals(input int unsigned length, input int unsigned refi);
    return (length + refi - 1) / refi;
  endfunction

  // Level of the switch rule: the waits span Na intervals before the clock
  // change and Nb after it, and the level leaves room for them and for the
  // interval rounded up at SRE.
  function automatic logic [4:0] draw_switch();
    int na;
    int nb;
    int level;
    next_sp = (with_self_refresh && $urandom_range(1) == 1) ? $urandom_range(2) : sp;
    do begin
      before_len = $urandom_range(0, hold_max);
      after_len  = $urandom_range(0, hold_max);
      na = intervals(before_len + HoldEdge, sp_refi[sp]);
      nb = intervals(after_len + HoldEdge, sp_refi[next_sp]);
    end while (rule_level && na + nb > 14);
    level = int'($signed(5'($urandom_range(31))));
    if (rule_level && level > 6 - na - nb) level = 6 - na - nb;
    return 5'(level);
  endfunction

  function automatic void set_sp(input int unsigned next);
    sp = next;
    timing = '0;
    timing.t_refipb = REFI_W'(sp_refi[sp]);
    timing.t_rfcpb = TIMER_W'(sp_rfcpb[sp]);
    timing.t_rfcab = TIMER_W'(sp_rfcab[sp]);
  endfunction

  function automatic void new_scheduler_mood();
    int unsigned pend_choice[4] = '{0, 3, 15, 60};
    int unsigned pull_choice[4] = '{0, 1, 5, 30};
    pending_percent  = pend_choice[$urandom_range(3)];
    pullin_percent   = pull_choice[$urandom_range(3)];
    urgent_delay_max = $urandom_range(0, sp_refi[2] / 3);
  endfunction

  function automatic void sequence_step();
    case (phase)
      PHASE_NORMAL: begin
        if (phase_left > 0) begin
          phase_left--;
        end else begin
          phase = PHASE_SETTLE;
          settle = 1'b1;
          settle_level = draw_switch();
          settle_time = 0;
          settle_done = 1'b0;
          settles++;
        end
      end
      PHASE_SETTLE: begin
        settle_time++;
        // Settled: the MRW entries run in a hold window of up to two
        // intervals, or of many in the hold test.
        if (settled && !settle_done) begin
          settle_done = 1'b1;
          settle      = 1'b0;
          hold        = 1'b1;
          phase_left  = before_len;
        end
        if (!settle_done && !settled && settle_time > SettleTimeout) begin
          error("settle did not reach its level");
          settle_time = 0;
        end
        if (settle_done) begin
          if (phase_left > 0) begin
            phase_left--;
          end else begin
            phase = with_self_refresh ? PHASE_SELF_REFRESH : PHASE_AFTER;
            self_refresh = with_self_refresh;
            if (with_self_refresh) self_refreshes++;
            phase_left = with_self_refresh ? $urandom_range(2, 400) : after_len;
          end
        end
      end
      PHASE_SELF_REFRESH: begin
        if (phase_left == 1 && next_sp != sp) begin
          set_sp(next_sp);
          sp_changes++;
        end
        if (phase_left > 0) begin
          phase_left--;
        end else begin
          self_refresh = 1'b0;
          phase = PHASE_AFTER;
          phase_left = after_len;
        end
      end
      PHASE_AFTER: begin
        if (phase_left > 0) begin
          phase_left--;
        end else begin
          // Admission opens with at most seven owed.
          if (rule_level && credit > CreditLimit - 1) begin
            error($sformatf("credit %0d when the hold window ends", credit));
          end
          hold = 1'b0;
          phase = PHASE_NORMAL;
          phase_left = $urandom_range(300, 4000);
          if (!fixed_mood) new_scheduler_mood();
        end
      end
      default: phase = PHASE_NORMAL;
    endcase
  endfunction

  // MAIN
  int unsigned reset_left = 0;
  int unsigned disable_left = 0;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", cycles));
    case (test_name)
      "random": begin
        reset_permille  = 0;
        enable_permille = 0;
      end
      "reset": begin
        reset_permille  = 2;
        enable_permille = 1;
      end
      "postpone": begin
        // Refresh goes only when urgent, so the credit sits at the top.
        pending_percent = 0;
        pullin_percent = 0;
        fixed_mood = 1'b1;
      end
      "hold": begin
        // Hold windows up to the longest the switch rule supports.
        hold_max = 700;
      end
      "limit": begin
        // Levels and windows outside the rule and no self-refresh, so the
        // credit reaches the limit inside a hold window.
        hold_max = 2000;
        rule_level = 1'b0;
        with_self_refresh = 1'b0;
        pending_percent = 0;
        fixed_mood = 1'b1;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase

    model_reset();
    set_sp(0);
    enable = 1'b1;
    done = 1'b0;
    refab_done = 1'b0;
    settle = 1'b0;
    hold = 1'b0;
    settle_level = '0;
    self_refresh = 1'b0;
    phase_left = 1000;

    repeat (3) @(posedge clk);
    #(DriveDelay);
    rst_n = 1'b1;
    in_reset = 1'b0;

    while (cycle < cycles) begin
      #(SampleDelay - DriveDelay);
      check_cycle();
      @(posedge clk);
      #(DriveDelay);
      cycle++;
      done = 1'b0;
      refab_done = 1'b0;

      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) begin
          rst_n = 1'b1;
          in_reset = 1'b0;
          model_reset();
        end
      end else if ($urandom_range(999) < reset_permille) begin
        rst_n = 1'b0;
        in_reset = 1'b1;
        resets_done++;
        reset_left = $urandom_range(1, 4);
        // The sequencer restarts from the beginning as well.
        phase = PHASE_NORMAL;
        phase_left = $urandom_range(100, 2000);
        settle = 1'b0;
        hold = 1'b0;
        self_refresh = 1'b0;
      end else if (phase == PHASE_NORMAL) begin
        if (disable_left > 0) begin
          disable_left--;
          if (disable_left == 0) enable = 1'b1;
        end else if ($urandom_range(999) < enable_permille) begin
          enable = 1'b0;
          enable_drops++;
          disable_left = $urandom_range(1, 50);
        end
      end
      if (!in_reset) sequence_step();
    end

    $display("refreshes: %0d REFpb (%0d pulled in, %0d urgent), %0d REFab", refpb_count, pulled_in,
             urgent_refreshes, refab_count);
    $display("credit range seen %0d to %0d; worst gap %0d SP0 cycles against a limit of %0d",
             credit_min, credit_max, worst_gap, worst_limit);
    $display(
        "%0d settles (%0d with REFab), %0d self-refresh periods, %0d set point changes, %0d rounded up",
        settles, settles_by_refab, self_refreshes, sp_changes, round_ups);
    $display("%0d resets, %0d enable drops", resets_done, enable_drops);
    $display("%0d cycles in hold windows, %0d REFpb at the limit in them", hold_cycles,
             hold_at_limit);

    // Coverage of the cases the test is for
    if (with_self_refresh && (settles_by_refab == 0 || self_refreshes == 0 || sp_changes == 0 ||
        round_ups == 0)) begin
      error("REFab, self-refresh, set point change or round-up not exercised");
    end
    if (credit_max != CreditLimit || (test_name != "postpone" && credit_min != -CreditLimit)) begin
      error($sformatf("credit limits not reached (%0d to %0d)", credit_min, credit_max));
    end
    if (hold_cycles == 0 || (test_name == "limit" && hold_at_limit == 0)) begin
      error("no hold window, or no refresh at the limit in the hold test");
    end
    if (test_name == "reset" && (resets_done == 0 || enable_drops == 0)) begin
      error("no reset or enable drop");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
