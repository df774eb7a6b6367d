// SWITCHES UNDER RANDOM TRAFFIC
// Every pair of set points in both directions, twice in hold mode and twice
// in drain mode, with random traffic on all ports running through each
// switch. The overhead of each switch is measured at the PHY and handshake
// ports by the monitor.
class fy_test_switch extends fy_test_perf;
  int overhead_limit = 96;
  int rounds = 2;
  logic [AXI_ADDR_W-1:0] pages[$];
  bit traffic_done;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 1000;
  endfunction

  task background();
    traffic_done = 0;
    stop_traffic = 0;
    fork
      begin
        random_traffic(pages, 1000000, 60, 8);
        traffic_done = 1;
      end
    join_none
  endtask

  task end_background();
    stop_traffic = 1;
    wait (traffic_done);
    env.wait_all_idle();
  endtask

  task set_drain(bit drain);
    env.set_ctrl(drain ? (env.ctrl_value | CTRL_DRAIN_MODE) : (env.ctrl_value & ~CTRL_DRAIN_MODE));
  endtask

  // Worst and mean overhead of the measured switches of one mode.
  function void summarize(string name, bit drain);
    int worst;
    int worst_from_cmd;
    real sum;
    int n;
    worst = 0;
    worst_from_cmd = 0;
    sum = 0;
    n = 0;
    foreach (mon.done_records[k]) begin
      if (mon.done_records[k].drain != drain) continue;
      n++;
      sum += mon.done_records[k].overhead;
      if (mon.done_records[k].overhead > worst) worst = int'(mon.done_records[k].overhead);
      if (mon.done_records[k].from_cmd > worst_from_cmd) begin
        worst_from_cmd = int'(mon.done_records[k].from_cmd);
      end
    end
    figure(name, $sformatf(
           "%s mode: %0d switches measured, overhead worst %0d, mean %0.1f cycles (limit %0d), worst %0d counted from the CMD write",
           drain ? "drain" : "hold", n, worst, n > 0 ? sum / n : 0.0, overhead_limit,
           worst_from_cmd));
    if (n == 0) fy_tb_log::error(name, $sformatf("no %s-mode switch measured", drain ? "drain" : "hold"));
    if (worst > overhead_limit) begin
      fy_tb_log::error(name, $sformatf(
                       "%s-mode switch overhead %0d cycles above %0d", drain ? "drain" : "hold",
                       worst, overhead_limit));
    end
  endfunction

  // Switches to sp with the meter armed, and reports the record.
  task measured_switch(string name, int sp);
    int seen;
    seen = mon.done_records.size();
    switch_to(sp, 1);
    // The record closes at the first column command at the new set point.
    for (int k = 0; k < 400 && mon.done_records.size() == seen; k++) #100ns;
    if (mon.done_records.size() == seen) begin
      fy_tb_log::info(name, $sformatf(
                      "switch to SP%0d not measured: no RD or WR within 40 us of its end", sp));
      mon.current = null;
    end else begin
      fy_tb_log::info(name, mon.done_records[$].describe());
    end
  endtask

  virtual task body();
    int sp_order[$];
    for (int row = 0; row < 2; row++) begin
      for (int bank = 0; bank < 4; bank++) begin
        for (int column = 0; column < 4; column++) begin
          pages.push_back({16'(row * 7 + 2), 2'(bank), 2'(column), 12'h000});
        end
      end
    end
    env.bringup();
    start_monitor();
    foreach (pages[k]) env.fill(pages[k], 4096);
    background();
    sp_order = '{1, 2, 0, 2, 1, 0};
    for (int drain = 0; drain < 2; drain++) begin
      set_drain(1'(drain));
      for (int round = 0; round < rounds; round++) begin
        foreach (sp_order[k]) begin
          #(fy_urand_range(1000, 4000) * 1ns);
          measured_switch("switch", sp_order[k]);
        end
      end
    end
    end_background();
    summarize("switch", 0);
    summarize("switch", 1);
  endtask
endclass

// SWITCH UNDER A WRITE FLOOD
// All ports write 2 KB bursts to channel 0 at rows spread over every bank,
// which keeps the write queue above its high watermark and lets refresh fall
// behind, and a switch is requested in each mode with the flood running.
// Neither state can be read from the ports, so the state reached is
// estimated and printed: refreshes owed from elapsed time against REFpb and
// REFab issued, and write beats accepted on channel 0 but not yet written.
class fy_test_switch_loaded extends fy_test_switch;
  logic [AXI_ADDR_W-1:0] flood_blocks[$];
  fy_axi_txn flood_txns[$];  // W beats still to come
  int unsigned flood_beats_done;  // W beats of the bursts dropped from flood_txns

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 200;
  endfunction

  // Channel-0 writes at random rows of every bank.
  task flood(int port);
    fork
      begin
        streams_running++;
        while (!stop_streams) begin
          while (env.master[port].pending() < 40 && !stop_streams) begin
            fy_axi_txn txn;
            txn = new();
            txn.write = 1;
            txn.id = AXI_ID_W'($urandom % 8);
            // 64-byte pairs on channel 0 only: byte, col0, bg, channel 0,
            // column, bank, row
            txn.addr = {16'(16'h0800 + $urandom % 4), 2'($urandom), 5'($urandom), 1'b0,
                        2'($urandom), 6'h0};
            txn.len = 1;
            txn.fill_payload(0);
            if (flood_blocks.size() < 2048) flood_blocks.push_back(txn.addr);
            flood_txns.push_back(txn);
            env.master[port].submit(txn);
          end
          @(negedge env.axi_vif[port].aclk);
        end
        streams_running--;
      end
    join_none
  endtask

  task loaded_switch(bit drain, int sp);
    int unsigned w_beats;
    int unsigned wr_before;
    real owed_cmd;
    int seen;
    set_drain(drain);
    flood_txns.delete();
    flood_beats_done = 0;
    wr_before = env.device[0].n_wr;
    for (int port = 0; port < env.num_ports; port++) flood(port);
    wait_cycles(8000);

    // Write beats the ports took for channel 0 that have no WR yet, an upper
    // bound on the writes in the channel queue. The command waits, for up to
    // 20000 cycles, until the backlog is past WR_HIGH with some margin.
    for (int k = 0; k < 20000; k += 16) begin
      fy_axi_txn open_txns[$];
      w_beats = 0;
      foreach (flood_txns[j]) begin
        if (flood_txns[j].w_sent == flood_txns[j].beats()) begin
          flood_beats_done += flood_txns[j].beats();
        end else begin
          open_txns.push_back(flood_txns[j]);
          w_beats += flood_txns[j].w_sent;
        end
      end
      flood_txns = open_txns;
      w_beats = flood_beats_done + w_beats - (env.device[0].n_wr - wr_before);
      if (w_beats >= 48) break;
      wait_cycles(16);
    end
    owed_cmd = mon.owed(0);
    seen = mon.done_records.size();
    switch_to(sp, 1);
    for (int k = 0; k < 400 && mon.done_records.size() == seen; k++) #100ns;
    figure("switch-loaded", $sformatf(
           "%s mode to SP%0d: refresh owed on channel 0 at the command %0.1f (most in the run %0.1f, limit 8), write beats taken by the ports and not yet written at the command %0d (WR_HIGH 32)",
           drain ? "drain" : "hold", sp, owed_cmd, mon.owed_max[0], w_beats));
    if (mon.done_records.size() == seen) begin
      fy_tb_log::error("switch-loaded", "switch not measured");
      mon.current = null;
    end else begin
      fy_tb_log::info("switch-loaded", mon.done_records[$].describe());
    end
    end_streams();
  endtask

  virtual task body();
    fy_axi_txn txn;
    env.bringup();
    start_monitor();
    ensure_sp0();
    saturate_ports();
    loaded_switch(0, 1);
    loaded_switch(1, 0);
    summarize("switch-loaded", 0);
    summarize("switch-loaded", 1);

    // Written blocks read back
    foreach (flood_blocks[k]) begin
      if (k % 8 != 0) continue;
      txn = new();
      txn.write = 0;
      txn.addr = flood_blocks[k];
      txn.len = 1;
      env.master[k % env.num_ports].submit(txn);
    end
    env.wait_all_idle();
  endtask
endclass

// READ ERROR AT A SWITCH
// A single read is the only traffic, and a switch is requested while it is
// in flight. The PHY returns reads 128 cycles after their RD, so the read is
// still in flight when admission stops. The read's RD, and in the second half
// its retry too, get rd_err. A case counts as reached when the first RD came
// before the CMD write completed and its data after 64 more cycles, which
// assumes admission stops within 64 cycles of the CMD write (about 25 are
// seen). For those the retry must come before SRE in drain mode and after SRX
// in hold mode. A single failure must return the data, a double one SLVERR.
class fy_test_switch_rderr extends fy_test_switch;
  int offsets = 12;
  int unsigned latency = 128;
  int unsigned stop_margin = 64;
  int reached[2][3];  // [drain][failures]

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 20;
  endfunction

  task one_case(bit drain, int failures, int offset_ns, int case_index);
    fy_axi_txn txn;
    logic [AXI_ADDR_W-1:0] addr;
    int ch;
    int sp;
    int target;
    int rd_base;
    int sre_base;
    int srx_base;
    int unsigned slverr_before;
    longint first_rd;
    longint retry_rd;
    longint sre;
    longint srx;
    bit in_flight;
    ch = case_index % 2;
    addr = {16'h0900, 2'(case_index), 5'(case_index >> 2), 1'(ch), 2'(case_index), 1'b0, 5'h0};
    env.write_block(0, addr, fy_random_data(), 6'h1);
    env.wait_all_idle();
    #300ns;
    current_sp(sp);
    target = (sp == 0) ? 1 : 0;
    rd_base = mon.rd_cycles[ch].size();
    sre_base = mon.sre_cycles[ch].size();
    srx_base = mon.srx_cycles[ch].size();
    slverr_before = env.sb.phy_slverr_seen;
    for (int k = 1; k <= failures; k++) env.phy[ch].inject_error(k);
    if (failures == 2) env.sb.phy_slverr_allowed++;
    txn = new();
    txn.write = 0;
    txn.id = 6'h5;
    txn.addr = addr;
    txn.len = 0;
    env.master[1].submit(txn);
    #(offset_ns * 1ns);
    switch_to(target);
    env.master[1].wait_done(txn);
    #300ns;

    if (mon.rd_cycles[ch].size() - rd_base != 2 || mon.sre_cycles[ch].size() - sre_base != 1 ||
        mon.srx_cycles[ch].size() - srx_base != 1) begin
      fy_tb_log::error("switch-rderr", $sformatf(
                       "case %0d: %0d RD, %0d SRE, %0d SRX on channel %0d, expected 2, 1, 1",
                       case_index, mon.rd_cycles[ch].size() - rd_base,
                       mon.sre_cycles[ch].size() - sre_base, mon.srx_cycles[ch].size() - srx_base,
                       ch));
      return;
    end
    first_rd = mon.rd_cycles[ch][rd_base];
    retry_rd = mon.rd_cycles[ch][rd_base+1];
    sre = mon.sre_cycles[ch][sre_base];
    srx = mon.srx_cycles[ch][srx_base];
    in_flight = first_rd < cmd_cycle && first_rd + latency > cmd_cycle + stop_margin;
    if (in_flight) begin
      reached[drain][failures]++;
      if (drain && retry_rd > sre) begin
        fy_tb_log::error("switch-rderr", $sformatf(
                         "drain mode: retry RD at %0d after SRE at %0d", retry_rd, sre));
      end
      if (!drain && retry_rd < srx) begin
        fy_tb_log::error("switch-rderr", $sformatf(
                         "hold mode: retry RD at %0d before SRX at %0d", retry_rd, srx));
      end
    end
    if (failures == 1 && (txn.rresp[0] != RESP_OKAY)) begin
      fy_tb_log::error("switch-rderr", $sformatf("one failure gave RRESP %0d", txn.rresp[0]));
    end
    if (failures == 2 && env.sb.phy_slverr_seen - slverr_before != 1) begin
      fy_tb_log::error("switch-rderr", $sformatf(
                       "double failure gave %0d SLVERR beats", env.sb.phy_slverr_seen - slverr_before));
    end
    fy_tb_log::info("switch-rderr", $sformatf(
                    "%s, %0d failures, CMD %0d ns after AR: RD %0d, CMD done %0d, retry %0d, SRE %0d, SRX %0d, RRESP %0d%s",
                    drain ? "drain" : "hold", failures, offset_ns, first_rd, cmd_cycle, retry_rd,
                    sre, srx, txn.rresp[0], in_flight ? ", in flight at the switch" : ""));
  endtask

  virtual task body();
    int case_index;
    env.dev_cfg.rd_latency = latency;
    env.bringup();
    start_monitor();
    case_index = 0;
    for (int drain = 0; drain < 2; drain++) begin
      set_drain(1'(drain));
      for (int failures = 1; failures <= 2; failures++) begin
        for (int k = 0; k < offsets; k++) begin
          one_case(1'(drain), failures, 20 + 15 * k, case_index);
          case_index++;
        end
        figure("switch-rderr", $sformatf(
               "%s mode, %0d failures: %0d of %0d reads in flight when the switch began",
               drain ? "drain" : "hold", failures, reached[drain][failures], offsets));
        if (reached[drain][failures] == 0) begin
          fy_tb_log::error("switch-rderr", $sformatf(
                           "%s mode, %0d failures: no read was in flight at a switch",
                           drain ? "drain" : "hold", failures));
        end
      end
    end
  endtask
endclass

// PORT TRAFFIC WHILE CCLK IS STOPPED
// The clock generator holds cclk low while it locks (+clk_gate_lock with a
// long +clk_lock_ns). Once the clock has stopped, every port is offered a
// write and a read, which the ports must take into their buffers, and the
// traffic completes after the switch.
class fy_test_switch_clkstop extends fy_test_switch;
  function new(fy_tb_env env);
    super.new(env);
    min_checked = 16;
  endfunction

  task one_switch(bit drain, int sp);
    fy_axi_txn writes[MAX_PORTS];
    fy_axi_txn reads[MAX_PORTS];
    longint unsigned accepted_before[MAX_PORTS];
    int unsigned accepted;
    time waited;
    realtime stopped_at;
    realtime gap;
    fy_axi_txn txn;
    set_drain(drain);
    fork
      switch_to(sp, 1);
      begin
        waited = 0;
        while (env.clk_vif.running !== 1'b0 && waited < 50us) begin
          #10ns;
          waited += 10ns;
        end
        stopped_at = $realtime;
        if (env.clk_vif.running !== 1'b0) begin
          fy_tb_log::error("switch-clkstop", "cclk did not stop during the switch");
        end else begin
          for (int port = 0; port < env.num_ports; port++) begin
            env.write_block(port, {16'h0A00, 2'(port), 5'(sp), 1'(port), 2'(port), 1'b0, 5'h0},
                            fy_random_data(), 6'h7, 0);
            writes[port] = env.last_txn;
            env.read_block(port, {16'h0A10, 2'(port), 5'(sp), 1'(port + 1), 2'(port), 1'b0, 5'h0},
                           reads[port], 6'h8, 0);
          end
          wait (env.clk_vif.running === 1'b1);
          gap = $realtime - stopped_at;
          accepted = 0;
          for (int port = 0; port < env.num_ports; port++) begin
            if (writes[port].addr_done && writes[port].w_sent == 1) accepted++;
            if (reads[port].addr_done) accepted++;
          end
          figure("switch-clkstop", $sformatf(
                 "%s mode to SP%0d: cclk stopped for %0.0f ns after the traffic was offered, %0d of %0d AW+W and AR taken meanwhile",
                 drain ? "drain" : "hold", sp, gap / 1ns, accepted, 2 * env.num_ports));
          if (accepted != 2 * env.num_ports) begin
            fy_tb_log::error("switch-clkstop", $sformatf(
                             "%0d of %0d bursts accepted while cclk was stopped", accepted,
                             2 * env.num_ports));
          end
        end
      end
    join
    env.wait_all_idle();
    for (int port = 0; port < env.num_ports; port++) begin
      env.read_block((port + 1) % env.num_ports, writes[port].addr, txn, 6'h9);
      if (txn.rdata[0] !== writes[port].wdata[0]) begin
        fy_tb_log::error("switch-clkstop", $sformatf(
                         "write of port %0d taken while cclk was stopped reads back wrong", port));
      end
    end
  endtask

  virtual task body();
    env.bringup();
    start_monitor();
    for (int port = 0; port < env.num_ports; port++) begin
      env.write_block(port, {16'h0A10, 2'(port), 5'(1), 1'(port + 1), 2'(port), 1'b0, 5'h0},
                      fy_random_data());
      env.write_block(port, {16'h0A10, 2'(port), 5'(0), 1'(port + 1), 2'(port), 1'b0, 5'h0},
                      fy_random_data());
    end
    one_switch(0, 1);
    one_switch(1, 0);
    foreach (mon.done_records[k]) fy_tb_log::info("switch-clkstop", mon.done_records[k].describe());
  endtask
endclass

// SWITCH BOUND
// Refresh intervals that the programmed waits of a switch from set point a to
// set point b can span, by the settle rule: Na before the clock change at a,
// Nb after it at b. A self-refresh entry is a switch from a set point to
// itself with an empty MRW table.
typedef logic [31:0] fy_mrw_words_t[MRW_ENTRIES];

class fy_switch_bound;
  localparam int unsigned Supported = 14;  // largest Na + Nb
  localparam int unsigned PhaseCycles = 3;
  localparam int unsigned XsrIntervals = 7;  // tXSR + 3 against tREFIpb in the registers

  static function int unsigned nonzero(int unsigned value);
    return (value == 0) ? 1 : value;
  endfunction

  static function int unsigned ceil_div(int unsigned n, int unsigned d);
    return (n + d - 1) / d;
  endfunction

  // W, the longest wait that can hold back the PREAB or the SRE
  static function int unsigned longest_wait(timing_t t);
    int unsigned waits[7];
    int unsigned longest;
    waits = '{t.t_rfcab, t.t_rfcpb, t.t_pbr2pbr, t.t_ras, t.t_rtp, t.t_wr, t.t_xp};
    longest = 1;
    foreach (waits[k]) if (nonzero(waits[k]) > longest) longest = nonzero(waits[k]);
    return longest;
  endfunction

  // A delay is a programmed wait too, but the rule does not say whether a
  // delay of 0 counts as 1. Callers pick the reading that errs their way.
  static function int unsigned mrw_cycles(timing_t t, fy_mrw_words_t words, bit after_change,
                                          bit zero_delay_counts);
    int unsigned sum;
    int unsigned delay;
    sum = 0;
    foreach (words[k]) begin
      if (!words[k][31] || words[k][30] != after_change) continue;
      delay = words[k][23:16];
      if (zero_delay_counts) delay = nonzero(delay);
      sum += nonzero(t.t_mrw) + nonzero(t.t_mrd) + delay;
    end
    return sum;
  endfunction

  static function int unsigned intervals_before(timing_t ta, fy_mrw_words_t words_b,
                                                bit zero_delay_counts = 1);
    return ceil_div(longest_wait(ta) + nonzero(ta.t_rp) + mrw_cycles(ta, words_b, 0,
                    zero_delay_counts) + PhaseCycles, nonzero(ta.t_refipb));
  endfunction

  static function int unsigned intervals_after(timing_t tb, fy_mrw_words_t words_b,
                                               bit zero_delay_counts = 1);
    return ceil_div(nonzero(tb.t_xsr) + mrw_cycles(tb, words_b, 1, zero_delay_counts) +
                    PhaseCycles, nonzero(tb.t_refipb));
  endfunction

  static function int unsigned span(timing_t ta, timing_t tb, fy_mrw_words_t words_b,
                                    bit zero_delay_counts = 1);
    return intervals_before(ta, words_b, zero_delay_counts) +
        intervals_after(tb, words_b, zero_delay_counts);
  endfunction

  static function int unsigned self_refresh_span(timing_t t);
    fy_mrw_words_t none;
    foreach (none[k]) none[k] = '0;
    return span(t, t, none);
  endfunction

  // String by a condition. A ternary of two literals would pad the shorter
  // one with spaces in a format.
  static function string pick(bit condition, string if_set, string if_clear);
    return condition ? if_set : if_clear;
  endfunction

  // The registers refuse a table with tXSR + 3 above 7 tREFIpb.
  static function bit table_legal(timing_t t);
    return nonzero(t.t_xsr) + PhaseCycles <= XsrIntervals * int'(t.t_refipb);
  endfunction
endclass

// REFUSED SWITCH
// Checks what a switch past the bound leaves behind: both refused bits, no
// SWITCH_DONE, the set point, cclk and the PHY request unchanged, and no
// MRW. With strict set, no PREAB, REFab or SRE either, which holds while
// power-down and self-refresh are off. With traffic set, column commands
// must go on after the refusal.
class fy_switch_refusal;
  localparam logic [11:0] RegIntStatus = 12'h00C;
  localparam logic [31:0] StatusRefused = 32'h400;
  localparam logic [31:0] IntSwitchDone = 32'h01;
  localparam logic [31:0] IntRefused = 32'h10;

  fy_tb_env env;
  longint watch_cycles = 2000;  // cycles watched once the refusal is seen
  int unsigned phy_requests;
  int unsigned clock_changes;  // clock generator requests with stop low
  int unsigned n_refused;

  // Counts at the request
  int from_sp;
  int unsigned phy_before;
  int unsigned clock_before;
  int unsigned rate_before[NUM_CHANNELS];
  int unsigned mrw_before[NUM_CHANNELS];
  int unsigned preab_before[NUM_CHANNELS];
  int unsigned refab_before[NUM_CHANNELS];
  int unsigned sre_before[NUM_CHANNELS];
  int unsigned columns_before;
  time requested_at;

  function new(fy_tb_env env);
    this.env = env;
    phy_requests = 0;
    clock_changes = 0;
    n_refused = 0;
  endfunction

  task start();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      automatic int c = ch;
      fork
        forever begin
          @(posedge env.phy_vif[c].req);
          phy_requests++;
        end
      join_none
    end
    fork
      forever begin
        @(posedge env.clk_vif.req);
        if (env.clk_vif.stop !== 1'b1) clock_changes++;
      end
    join_none
  endtask

  function int unsigned columns();
    int unsigned n;
    n = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) n += env.device[ch].n_rd + env.device[ch].n_wr;
    return n;
  endfunction

  // Clears both interrupt bits of a switch and records the counts.
  task snapshot(int sp);
    env.reg_write(RegIntStatus, IntSwitchDone | IntRefused);
    from_sp = sp;
    phy_before = phy_requests;
    clock_before = clock_changes;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      rate_before[ch] = env.device[ch].n_rate_changes;
      mrw_before[ch] = env.device[ch].n_mrw;
      preab_before[ch] = env.device[ch].n_preab;
      refab_before[ch] = env.device[ch].n_refab;
      sre_before[ch] = env.device[ch].n_sre;
    end
    columns_before = columns();
    requested_at = $time;
  endtask

  // Polls STATUS until SWITCH_REFUSED is set or the set point moves, then
  // watches watch_cycles more.
  task wait_outcome(time limit);
    logic [31:0] status;
    longint first_cycle;
    time started;
    started = $time;
    do begin
      #200ns;
      env.reg_read(REG_STATUS, status);
    end while ((status & StatusRefused) == 0 && int'(status[1:0]) == from_sp &&
               $time - started < limit);
    first_cycle = env.device[0].cycle;
    started = $time;
    while (env.device[0].cycle - first_cycle < watch_cycles && $time - started < 100us) #100ns;
  endtask

  task verify(string name, int target, bit strict, bit traffic, bit irq_enabled, output bit clean);
    logic [31:0] status;
    logic [31:0] int_status;
    string what;
    env.reg_read(REG_STATUS, status);
    env.reg_read(RegIntStatus, int_status);
    what = $sformatf("switch from SP%0d to SP%0d past the bound", from_sp, target);
    clean = 0;
    if ((status & StatusRefused) == 0) begin
      fy_tb_log::error(name, $sformatf("%s: STATUS.SWITCH_REFUSED clear, STATUS %08h", what, status
                       ));
    end else if (int'(status[1:0]) != from_sp || env.clk_vif.cur_sp !== 2'(from_sp)) begin
      fy_tb_log::error(name, $sformatf(
                       "%s: STATUS.CUR_SP %0d, cclk at SP%0d", what, status[1:0], env.clk_vif.cur_sp
                       ));
    end else if ((status & (STATUS_SWITCH_BUSY | STATUS_CMD_PENDING)) != 0) begin
      fy_tb_log::error(name, $sformatf("%s: STATUS %08h still busy", what, status));
    end else if ((int_status & IntRefused) == 0 || (int_status & IntSwitchDone) != 0) begin
      fy_tb_log::error(name, $sformatf("%s: INT_STATUS %08h", what, int_status));
    end else if (irq_enabled && env.apb_vif.irq !== 1'b1) begin
      fy_tb_log::error(name, $sformatf("%s: irq_o low with SWITCH_REFUSED enabled", what));
    end else if (phy_requests != phy_before || clock_changes != clock_before) begin
      fy_tb_log::error(name, $sformatf(
                       "%s: %0d PHY requests and %0d clock changes", what,
                       phy_requests - phy_before, clock_changes - clock_before));
    end else begin
      clean = 1;
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      fy_device dev;
      dev = env.device[ch];
      if (dev.n_rate_changes != rate_before[ch] || dev.n_mrw != mrw_before[ch] ||
          (strict && (dev.n_preab != preab_before[ch] || dev.n_refab != refab_before[ch] ||
                      dev.n_sre != sre_before[ch]))) begin
        fy_tb_log::error(name, $sformatf(
                         "%s: channel %0d saw %0d rate changes, %0d MRW, %0d PREAB, %0d REFab, %0d SRE",
                         what, ch, dev.n_rate_changes - rate_before[ch], dev.n_mrw - mrw_before[ch],
                         dev.n_preab - preab_before[ch], dev.n_refab - refab_before[ch],
                         dev.n_sre - sre_before[ch]));
        clean = 0;
      end
    end
    if (traffic && columns() == columns_before) begin
      fy_tb_log::error(name, $sformatf("%s: no RD or WR after the request", what));
      clean = 0;
    end
    if (clean) n_refused++;
    fy_tb_log::info(name, $sformatf(
                    "%s: STATUS %08h, INT_STATUS %08h, irq_o %b, %0d column commands in the %0.1f us after the request",
                    what, status, int_status, env.apb_vif.irq, columns() - columns_before,
                    ($time - requested_at) / 1us));
  endtask

  // Software switch to target, which the bound must refuse.
  task request(string name, int sp, int target, bit strict, bit traffic, bit irq_enabled,
               output bit clean);
    snapshot(sp);
    env.reg_write(REG_CMD, {26'h0, 2'(target), 2'b00, CMD_OP_SWITCH});
    wait_outcome(50us);
    verify(name, target, strict, traffic, irq_enabled, clean);
  endtask
endclass

// SWITCH TEST SELECTION
function automatic fy_test fy_make_switch_test(string name, fy_tb_env env);
  fy_test_switch switch_test;
  fy_test_switch_loaded loaded;
  fy_test_switch_rderr rderr;
  fy_test_switch_clkstop clkstop;
  case (name)
    "switch": begin
      switch_test = new(env);
      return switch_test;
    end
    "switch-loaded": begin
      loaded = new(env);
      return loaded;
    end
    "switch-rderr": begin
      rderr = new(env);
      return rderr;
    end
    "switch-clkstop": begin
      clkstop = new(env);
      return clkstop;
    end
    "switch-refedge-hold", "switch-refedge-drain", "switch-refused":
    return fy_make_switch_bound_test(name, env);
    "pd-idle-sp1", "pd-idle-sp2": return fy_make_refresh_test(name, env);
    default: return fy_make_reset_test(name, env);
  endcase
endfunction
