// PHY EVENTS OF THE REAL-TIME AND POWER-STATE TESTS
// Taken from the device models after each controller clock edge, once the
// commands of that edge are applied.
class fy_rt_watch;
  fy_tb_env env;

  // COLUMN COMMANDS ON WATCHED BLOCKS
  bit watched[logic [BURST_ADDR_W-1:0]];
  time wr_times[logic [BURST_ADDR_W-1:0]][$];
  time rd_times[logic [BURST_ADDR_W-1:0]][$];

  // POWER-DOWN
  int unsigned n_pde[NUM_CHANNELS];
  int unsigned n_pdx[NUM_CHANNELS];
  int unsigned pdx_at_tcke[NUM_CHANNELS];  // PDX in the first cycle tCKE allows
  int unsigned first_at_txp[NUM_CHANNELS];  // first command after PDX in the first cycle tXP allows
  int unsigned refresh_after_pdx[NUM_CHANNELS];
  int unsigned request_after_pdx[NUM_CHANNELS];
  longint shortest_pd[NUM_CHANNELS];  // PDE to PDX
  bit after_pdx[NUM_CHANNELS];
  longint last_column[NUM_CHANNELS];
  int unsigned pd_idle = 0;  // PD_IDLE as programmed, zero skips the check

  function new(fy_tb_env env);
    this.env = env;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      n_pde[ch] = 0;
      n_pdx[ch] = 0;
      pdx_at_tcke[ch] = 0;
      first_at_txp[ch] = 0;
      refresh_after_pdx[ch] = 0;
      request_after_pdx[ch] = 0;
      shortest_pd[ch] = -1;
      after_pdx[ch] = 0;
      last_column[ch] = -1;
    end
  endfunction

  static function logic [BURST_ADDR_W-1:0] block_of(int ch, dram_addr_t addr);
    return {addr.row, addr.bank, addr.col[5:1], 1'(ch), addr.bg, addr.col[0]};
  endfunction

  function void watch(logic [AXI_ADDR_W-1:0] addr);
    watched[addr[AXI_ADDR_W-1:BURST_OFFSET_W]] = 1;
  endfunction

  // Time of the first WR to the block of addr at or after t, or -1.
  function longint first_wr_after(logic [AXI_ADDR_W-1:0] addr, time t);
    logic [BURST_ADDR_W-1:0] block;
    block = addr[AXI_ADDR_W-1:BURST_OFFSET_W];
    if (!wr_times.exists(block)) return -1;
    foreach (wr_times[block][k]) if (wr_times[block][k] >= t) return longint'(wr_times[block][k]);
    return -1;
  endfunction

  function int unsigned wr_count(logic [AXI_ADDR_W-1:0] addr);
    logic [BURST_ADDR_W-1:0] block;
    block = addr[AXI_ADDR_W-1:BURST_OFFSET_W];
    return wr_times.exists(block) ? wr_times[block].size() : 0;
  endfunction

  task run();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      automatic int c = ch;
      fork
        forever begin
          @(env.device[c].edge_done);
          on_edge(c);
        end
      join_none
    end
  endtask

  // Kind of the first command of this edge other than PDX, or "".
  static function string command_kind(fy_device dev);
    longint c;
    c = dev.cycle;
    if (dev.last_refpb == c || dev.last_refab == c) return "refresh";
    if (dev.last_act == c || dev.last_rd == c || dev.last_wr == c) return "request";
    if (dev.last_pre == c || dev.last_preab == c || dev.last_mrw == c) return "other";
    if (dev.last_pde == c || dev.last_sre == c) return "other";
    return "";
  endfunction

  function void on_edge(int ch);
    fy_device dev;
    longint c;
    logic [BURST_ADDR_W-1:0] block;
    string kind;
    dev = env.device[ch];
    c = dev.cycle;

    // Column commands
    if (dev.last_wr == c) begin
      block = block_of(ch, dev.wr_addr);
      if (watched.exists(block)) wr_times[block].push_back($time);
    end
    if (dev.last_rd == c && dev.rd_pipe.size() > 0) begin
      block = block_of(ch, dev.rd_pipe[$].addr);
      if (watched.exists(block)) rd_times[block].push_back($time);
    end

    // Power-down entry and exit. PDE needs PD_IDLE cycles with an empty
    // queue, so it never comes sooner after a column command.
    if (dev.last_rd == c || dev.last_wr == c) last_column[ch] = c;
    if (dev.last_pde == c) begin
      n_pde[ch]++;
      if (pd_idle > 0 && last_column[ch] >= 0 && c - last_column[ch] < longint'(pd_idle)) begin
        fy_tb_log::error($sformatf("pd ch%0d", ch), $sformatf(
                         "PDE %0d cycles after a column command, PD_IDLE %0d", c - last_column[ch],
                         pd_idle));
      end
    end
    if (dev.last_pdx == c) begin
      n_pdx[ch]++;
      if (c - dev.last_pde == longint'(dev.tm.t_cke == 0 ? 1 : dev.tm.t_cke)) pdx_at_tcke[ch]++;
      if (shortest_pd[ch] < 0 || c - dev.last_pde < shortest_pd[ch]) begin
        shortest_pd[ch] = c - dev.last_pde;
      end
      after_pdx[ch] = 1;
      return;
    end
    if (after_pdx[ch]) begin
      kind = command_kind(dev);
      if (kind != "") begin
        after_pdx[ch] = 0;
        if (c - dev.last_pdx == longint'(dev.tm.t_xp == 0 ? 1 : dev.tm.t_xp)) first_at_txp[ch]++;
        if (kind == "refresh") refresh_after_pdx[ch]++;
        if (kind == "request") request_after_pdx[ch]++;
      end
    end
  endfunction
endclass

// AR PACING OF THE REAL-TIME PORT
// A bucket of burst beats that gains rate beats per cycle and pays the beats
// of each read at its AR handshake, so the reads accepted in any n cycles
// carry at most burst + rate * (n - 1) beats.
class fy_rt_pacer;
  real burst;  // beats
  real rate;  // beats per cycle
  real level;
  real last_cycle;

  function new(real burst, real rate);
    this.burst = burst;
    this.rate = rate;
    level = burst;
    last_cycle = 0;
  endfunction

  function real level_at(real cycle);
    real value;
    value = level + rate * (cycle - last_cycle);
    return value > burst ? burst : value;
  endfunction

  function void take(real cycle, int beats);
    level = level_at(cycle) - real'(beats);
    last_cycle = cycle;
  endfunction
endclass

// Frame of the P3RT and power-state tests. Port 2 of P3RT is the real-time
// port. It is programmed as a display controller would program it:
//   ARUSER 6, a deadline 96 cycles after admission, with URGENCY.THRESH 8,
//     so every real-time read is urgent from its admission,
//   URGENCY.QUEUE_WAIT at its reset value of 1024,
//   RT_LIMIT 32 beats, two reads of 16 beats accepted at a time,
//   PAGE.RT_RESERVE 16 queue entries, the least value P3RT takes, which
//     equals its reset value,
//   QoS of every port at its reset values.
// With reset_settings set, URGENCY and PAGE keep their reset values
// (THRESH 4, QUEUE_WAIT 1024, RT_RESERVE 16) and only RT_LIMIT is written.
// Each real-time read then takes the next 4 KB page of 256 from 0x02000000,
// starts at the page base and draws its ARUSER from 0 to 255 and its ARID
// from 0 to 7, and the general ports issue 2-beat bursts anywhere in the
// 4 GB space.
class fy_test_rt extends fy_test_perf;
  localparam int RtPort = 2;
  localparam real LatencyLimit = 300.0;  // controller cycles at SP0
  localparam logic [11:0] RegPdIdleCycles = 12'h02C;
  localparam logic [11:0] RegSrIdleCycles = 12'h030;
  localparam logic [11:0] RegRtPrefetch = 12'h034;
  localparam logic [11:0] RegRtLimit = 12'h03C;
  localparam logic [31:0] StatusWmTimeout = 32'h80;
  localparam logic [15:0] RtBudgetRate = 16'h0080;  // half a token per cycle
  localparam logic [15:0] RtBudgetBurst = 16'd128;
  localparam longint RtStartCycles = 300;  // QoS writes to the first read, reset settings
  localparam logic [AXI_ADDR_W-1:0] RtPageBase = 32'h0200_0000;
  localparam int RtPageCount = 256;
  localparam real PacerBurst = 96.0;  // beats, QOS_BURST less RT_LIMIT
  localparam real PacerRate = 0.49;  // beats per cycle, below QOS_RATE
  localparam int unsigned PairReads = 32;  // outstanding per general port
  localparam int unsigned PairWrites = 24;

  // DISPLAY PORT SETTINGS
  int unsigned rt_deadline = 6;
  int unsigned urgency_thresh = 8;
  int unsigned queue_wait = 1024;
  int unsigned rt_limit = 32;
  int unsigned rt_reserve;
  bit reset_settings = 0;
  fy_rt_pacer pacer;  // paces the AR handshakes of rt_stream when set

  // LATENCY BUDGET
  int unsigned drain_cycles;
  int unsigned t_rtw;
  int unsigned t_wtr;

  fy_rt_watch watch;
  fy_axi_txn rt_reads[$];
  logic [AXI_ADDR_W-1:0] pool[$];  // pages of the general ports
  logic [AXI_ADDR_W-1:0] rt_pages[$];  // pages the real-time port reads
  int unsigned read_pct[MAX_PORTS];  // of the general streams

  // +rt_thresh and +rt_queue_wait override URGENCY.THRESH and
  // URGENCY.QUEUE_WAIT, to see a test fail without urgency.
  function new(fy_tb_env env);
    super.new(env);
    rt_reserve = env.rt_reserve_least;
    void'($value$plusargs("rt_thresh=%d", urgency_thresh));
    void'($value$plusargs("rt_queue_wait=%d", queue_wait));
  endfunction

  function bit is_p3rt();
    return env.num_ports == 3 && env.read_only[RtPort];
  endfunction

  function void use_reset_settings();
    reset_settings = 1;
    urgency_thresh = 4;
    queue_wait = 1024;
    rt_reserve = env.rt_reserve_least;
  endfunction

  task program_display();
    if (!reset_settings) begin
      env.reg_write(REG_URGENCY, {16'(queue_wait), 8'h0, 8'(urgency_thresh)});
      env.reg_write(REG_PAGE, {18'h0, 6'(rt_reserve), 8'h0});
    end
    env.reg_write(RegRtLimit, 32'(rt_limit));
  endtask

  // Pools: 32 general pages over two rows of every bank and both channels,
  // and 16 real-time pages in one other row of the same banks, so the two
  // kinds of traffic meet as row misses.
  task setup();
    for (int row = 0; row < 2; row++) begin
      for (int bank = 0; bank < 4; bank++) begin
        for (int column = 0; column < 4; column++) begin
          pool.push_back({16'(16'h0200 + row), 2'(bank), 2'(column), 12'h000});
        end
      end
    end
    if (reset_settings) begin
      for (int k = 0; k < RtPageCount; k++) rt_pages.push_back(RtPageBase + 32'(4096 * k));
    end else begin
      for (int bank = 0; bank < 4; bank++) begin
        for (int column = 0; column < 4; column++) begin
          rt_pages.push_back({16'h0300, 2'(bank), 2'(column), 12'h000});
        end
      end
    end
    env.bringup();
    start_monitor();
    ensure_sp0();
    watch = new(env);
    watch.run();
    if (is_p3rt()) program_display();
    fill_pages(rt_pages, reset_settings ? 512 : 4096);
  endtask

  // Writes the first bytes of every page through the general ports and
  // waits for their B, so it can run beside streams, unlike env.fill.
  task fill_pages(logic [AXI_ADDR_W-1:0] pages[$], int bytes = 4096);
    fy_axi_txn txns[$];
    fy_axi_txn txn;
    foreach (pages[k]) begin
      for (int offset = 0; offset < bytes; offset += 512) begin
        txn = new();
        txn.write = 1;
        txn.id = 6'h3E;
        txn.addr = pages[k] + 32'(offset);
        txn.len = 15;
        txn.fill_payload(0);
        env.master[txns.size() % 2].submit(txn);
        txns.push_back(txn);
      end
    end
    foreach (txns[k]) env.master[txns[k].port].wait_done(txns[k]);
  endtask

  // Controller cycles at SP0
  function real cycles_of(time t);
    return real'(t) / (CclkPeriodNs[0] * 1000.0);
  endfunction

  function real latency_cycles(fy_axi_txn txn);
    return cycles_of(txn.t_done - txn.t_addr);
  endfunction

  function fy_axi_txn rt_read(logic [AXI_ADDR_W-1:0] page, int beats, logic [AXI_ID_W-1:0] id);
    fy_axi_txn txn;
    txn = new();
    txn.write = 0;
    txn.id = id;
    txn.len = AXI_LEN_W'(beats - 1);
    if (reset_settings) begin
      txn.user = AXI_USER_W'($urandom);
      txn.addr = page;
    end else begin
      txn.user = AXI_USER_W'(rt_deadline);
      txn.addr = page + 32'(fy_urand_range(0, 128 - beats) * 32);
    end
    return txn;
  endfunction

  // Page and ID of the n-th real-time read
  function logic [AXI_ADDR_W-1:0] rt_page(int unsigned serial);
    if (reset_settings) return rt_pages[serial%rt_pages.size()];
    return rt_pages[$urandom%rt_pages.size()];
  endfunction

  function logic [AXI_ID_W-1:0] rt_id(int unsigned serial);
    return reset_settings ? AXI_ID_W'($urandom % 8) : AXI_ID_W'(serial % 4);
  endfunction

  function real now_cycles();
    return cycles_of($time);
  endfunction

  // STREAMS
  // Random bursts of up to 16 beats over the general pool, kept at depth
  // offered or outstanding.
  task general_stream(int port, int depth, int unsigned reads);
    read_pct[port] = reads;
    fork
      begin
        streams_running++;
        while (!stop_streams) begin
          while (env.master[port].pending() < depth && !stop_streams) begin
            fy_axi_txn txn;
            txn = fy_axi_txn::random_burst(port, $urandom % 100 >= read_pct[port],
                                           pool[$urandom%pool.size()], 4096, 16, 1);
            env.master[port].submit(txn);
          end
          @(negedge env.axi_vif[port].aclk);
        end
        streams_running--;
      end
    join_none
  endtask

  // Real-time reads of min_beats to max_beats, at most depth outstanding,
  // with a random pause of up to gap_ns after each.
  task rt_stream(int depth, int min_beats, int max_beats, int gap_ns);
    fork
      begin
        int unsigned serial;
        serial = 0;
        streams_running++;
        while (!stop_streams) begin
          if (env.master[RtPort].pending() < depth) begin
            fy_axi_txn txn;
            if (reset_settings) begin
              txn = rt_read(rt_page(serial), fy_urand_range(min_beats, max_beats), rt_id(serial));
            end else begin
              txn = rt_read(rt_pages[$urandom%rt_pages.size()], fy_urand_range(min_beats, max_beats),
                            AXI_ID_W'(serial % 4));
            end
            while (pacer != null && pacer.level_at(now_cycles()) < real'(txn.beats())) begin
              @(negedge env.axi_vif[RtPort].aclk);
            end
            env.master[RtPort].submit(txn);
            rt_reads.push_back(txn);
            serial++;

            // One AR at a time, so the level is taken at its handshake
            if (pacer != null) begin
              while (!txn.addr_done && !stop_streams) @(negedge env.axi_vif[RtPort].aclk);
              pacer.take(real'(txn.t_addr) / (CclkPeriodNs[0] * 1000.0), txn.beats());
            end
            if (gap_ns > 0) #(fy_urand_range(0, gap_ns) * 1ns);
          end else begin
            @(negedge env.axi_vif[RtPort].aclk);
          end
        end
        streams_running--;
      end
    join_none
  endtask

  // SWITCHES
  task write_switch(int sp, output longint at_cycle);
    env.reg_write(REG_CMD, cmd_value(sp));
    at_cycle = mon.cycle();
  endtask

  task wait_switch_done(int sp, time limit);
    logic [31:0] status;
    time started;
    started = $time;
    do begin
      #200ns;
      read_status(status);
    end while (!(int'(status[1:0]) == sp && (status & (STATUS_SWITCH_BUSY | STATUS_CMD_PENDING)) == 0)
               && $time - started < limit);
    if (int'(status[1:0]) != sp || (status & STATUS_SWITCH_BUSY) != 0) begin
      fy_tb_log::error("switch", $sformatf(
                       "no switch to SP%0d within %0t, STATUS %08h", sp, limit, status));
    end
  endtask

  // First SRE of either channel after cycle, or -1.
  function longint first_sre_after(longint cycle);
    longint first;
    first = -1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      foreach (mon.sre_cycles[ch][k]) begin
        if (mon.sre_cycles[ch][k] > cycle && (first < 0 || mon.sre_cycles[ch][k] < first)) begin
          first = mon.sre_cycles[ch][k];
          break;
        end
      end
    end
    return first;
  endfunction

  // LATENCY REPORT
  // Histogram in 25-cycle bins, mean, 99th percentile and worst case of the
  // completed reads. With enforce set, every read of up to 16 beats above
  // the limit is an error.
  function void report_latency(string name, fy_axi_txn reads[$], bit enforce = 1);
    real values[$];
    int unsigned histogram[13];
    real sum;
    real worst;
    int worst_index;
    string text;
    foreach (histogram[b]) histogram[b] = 0;
    sum = 0;
    worst = 0;
    worst_index = -1;
    foreach (reads[k]) begin
      real cycles;
      if (!reads[k].done || reads[k].aborted || reads[k].ctrl_reset_hit) continue;
      cycles = latency_cycles(reads[k]);
      values.push_back(cycles);
      sum += cycles;
      histogram[(int'(cycles) / 25 > 12) ? 12 : int'(cycles) / 25]++;
      if (cycles > worst) begin
        worst = cycles;
        worst_index = k;
      end
      if (enforce && cycles > LatencyLimit && reads[k].beats() <= 16) begin
        fy_tb_log::error(name, $sformatf(
                         "real-time read of %0d beats took %0.1f cycles (limit %0.0f), AR at %0t: %s",
                         reads[k].beats(), cycles, LatencyLimit, reads[k].t_addr,
                         reads[k].describe()));
      end
    end
    if (values.size() == 0) begin
      fy_tb_log::error(name, "no real-time read completed");
      return;
    end
    values.sort();
    text = "";
    foreach (histogram[b]) begin
      if (b < 12) text = {text, $sformatf(" %0d-%0d:%0d", 25 * b, 25 * b + 24, histogram[b])};
      else text = {text, $sformatf(" 300+:%0d", histogram[b])};
    end
    figure(name, $sformatf("SP0 real-time read latency histogram (cycles: reads)%s", text));
    figure(name, $sformatf(
           "%0d real-time reads, mean %0.1f, 99th percentile %0.1f, worst %0.1f cycles (%0d beats), limit %0.0f",
           values.size(), sum / values.size(), values[(values.size() * 99) / 100],
           worst, reads[worst_index].beats(), LatencyLimit));
  endfunction

  // REAL-TIME BUDGET
  task program_rt_qos(logic [15:0] rate, logic [15:0] burst, logic [15:0] starve_bound);
    set_port_reg(RtPort, REG_QOS_RATE, {16'h0, rate});
    set_port_reg(RtPort, REG_QOS_BURST, {16'h0, burst});
    set_port_reg(RtPort, REG_STARVE_BOUND, {16'h0, starve_bound});
  endtask

  // A budget above the offered load of the latency tests, with the bucket
  // left to fill before the first real-time read.
  task program_rt_budget(output time bucket_full_at);
    program_rt_qos(RtBudgetRate, RtBudgetBurst, 16'd256);
    if (reset_settings) wait_cycles(RtStartCycles);
    else wait_cycles(longint'(RtBudgetBurst) * 256 / longint'(RtBudgetRate) + 8);
    bucket_full_at = $time;
  endtask

  // The latency limit holds while the port stays within budget, which it
  // does when its bucket was full at the first AR and, in every interval of
  // n cycles, the beats it accepts are at most burst - L + rate * (n - 1),
  // with L the larger of RT_LIMIT and the longest read. A load that breaks
  // this is an error of the test, since the limit would not apply.
  function void check_within_budget(string name, fy_axi_txn reads[$], logic [15:0] rate,
                                    logic [15:0] burst, time bucket_full_at);
    real period_ps;
    real tokens;
    real at_cycle[$];
    int beats[$];
    int unsigned longest;
    int unsigned accepted;
    int unsigned violations;
    real margin;
    real least_margin;
    period_ps = CclkPeriodNs[0] * 1000.0;
    tokens = real'(rate) / 256.0;
    longest = rt_limit;
    foreach (reads[k]) begin
      if (!reads[k].addr_done) continue;
      if (reads[k].t_addr < bucket_full_at) begin
        fy_tb_log::error(name, $sformatf(
                         "real-time AR at %0t, before the bucket was full at %0t", reads[k].t_addr,
                         bucket_full_at));
      end
      at_cycle.push_back(real'(reads[k].t_addr) / period_ps);
      beats.push_back(reads[k].beats());
      if (reads[k].beats() > longest) longest = reads[k].beats();
    end
    violations = 0;
    least_margin = real'(burst);
    for (int first = 0; first < at_cycle.size(); first++) begin
      accepted = 0;
      for (int last = first; last < at_cycle.size(); last++) begin
        accepted += beats[last];
        margin = real'(burst) - real'(longest) +
            tokens * (at_cycle[last] - at_cycle[first]) - real'(accepted);
        if (margin < least_margin) least_margin = margin;
        if (margin < 0) begin
          violations++;
          if (violations <= 5) begin
            fy_tb_log::error(name, $sformatf(
                             "real-time port over its budget condition: %0d beats accepted from %0.0f to %0.0f cycles, QOS_RATE 0x%04h, QOS_BURST %0d, L %0d",
                             accepted, at_cycle[first], at_cycle[last], rate, burst, longest));
          end
        end
      end
    end
    figure(name, $sformatf(
           "real-time port budget: QOS_RATE 0x%04h, QOS_BURST %0d, L %0d, %0d reads, least margin of the interval condition %0.1f beats",
           rate, burst, longest, at_cycle.size(), least_margin));
  endfunction

  // LATENCY BUDGET
  // 117 cycles, one per beat after the first, one write drain of
  // DRAIN_CYCLES and a turnaround on either side of it, tRTW or tWTR plus two
  // cycles each, from WATERMARK and the SP0 timing table as read back.
  task read_latency_budget();
    logic [31:0] value;
    env.reg_read(REG_WATERMARK, value);
    drain_cycles = 32'(value[31:24]);
    env.reg_read(REG_TIMING_BASE + 12'h024, value);
    t_wtr = (value[7:0] == 0) ? 1 : 32'(value[7:0]);
    env.reg_read(REG_TIMING_BASE + 12'h028, value);
    t_rtw = (value[7:0] == 0) ? 1 : 32'(value[7:0]);
  endtask

  function int unsigned latency_budget(int beats);
    return 117 + int'(beats) - 1 + drain_cycles + (t_rtw + 2) + (t_wtr + 2);
  endfunction

  // Every read of up to 16 beats above its budget is an error. The limit of
  // 300 cycles is checked by report_latency.
  function void check_latency_budget(string name, fy_axi_txn reads[$]);
    real cycles;
    real excess;
    real worst;
    real worst_excess;
    int worst_index;
    int excess_index;
    int unsigned over_limit;
    int unsigned over_budget;
    int unsigned counted;
    worst = 0;
    worst_excess = 0;
    worst_index = -1;
    excess_index = -1;
    over_limit = 0;
    over_budget = 0;
    counted = 0;
    foreach (reads[k]) begin
      if (!reads[k].done || reads[k].aborted || reads[k].ctrl_reset_hit) continue;
      if (reads[k].beats() > 16) continue;
      counted++;
      cycles = latency_cycles(reads[k]);
      excess = cycles - real'(latency_budget(reads[k].beats()));
      if (worst_index < 0 || cycles > worst) begin
        worst = cycles;
        worst_index = k;
      end
      if (excess_index < 0 || excess > worst_excess) begin
        worst_excess = excess;
        excess_index = k;
      end
      if (cycles > LatencyLimit) over_limit++;
      if (excess > 0) begin
        over_budget++;
        fy_tb_log::error(name, $sformatf(
                         "real-time read of %0d beats with ARUSER %0d took %0.1f cycles, budget %0d, AR at %0t: %s",
                         reads[k].beats(), reads[k].user, cycles, latency_budget(reads[k].beats()),
                         reads[k].t_addr, reads[k].describe()));
      end
    end
    if (counted == 0) begin
      fy_tb_log::error(name, "no real-time read of up to 16 beats completed");
      return;
    end
    figure(name, $sformatf(
           "%0d real-time reads: worst %0.1f cycles (%0d beats, ARUSER %0d), %0d above %0.0f cycles, least margin to the latency budget %0.1f cycles",
           counted, worst, reads[worst_index].beats(), reads[worst_index].user, over_limit,
           LatencyLimit, -worst_excess));
    figure(name, $sformatf(
           "worst excess over the latency budget %0.1f cycles (%0d beats, ARUSER %0d, budget %0d), %0d reads above their budget (DRAIN_CYCLES %0d, tRTW %0d, tWTR %0d, 16-beat budget %0d)",
           worst_excess, reads[excess_index].beats(), reads[excess_index].user, latency_budget(
           reads[excess_index].beats()), over_budget, drain_cycles, t_rtw, t_wtr,
           latency_budget(16)));
  endfunction

  // Bound for a read admitted over budget. Each request waits at most
  // STARVE_BOUND plus 3 cycles for admission, a read has at most the larger
  // of RT_LIMIT and its own beats in requests queued at the port, and the
  // latency limit covers the rest of its way.
  function real starvation_limit(int beats, int unsigned starve_bound);
    int unsigned requests;
    requests = (beats > int'(rt_limit)) ? beats : rt_limit;
    return real'(requests) * real'(starve_bound + 3) + LatencyLimit;
  endfunction

  function void check_starvation_latency(string name, fy_axi_txn reads[$],
                                         int unsigned starve_bound);
    real cycles;
    real worst_ratio;
    int unsigned late;
    int unsigned over_limit;
    int unsigned counted;
    late = 0;
    over_limit = 0;
    counted = 0;
    worst_ratio = 0;
    foreach (reads[k]) begin
      if (!reads[k].done || reads[k].aborted || reads[k].ctrl_reset_hit) continue;
      counted++;
      cycles = latency_cycles(reads[k]);
      if (cycles > LatencyLimit) over_limit++;
      if (cycles / starvation_limit(reads[k].beats(), starve_bound) > worst_ratio) begin
        worst_ratio = cycles / starvation_limit(reads[k].beats(), starve_bound);
      end
      if (cycles > starvation_limit(reads[k].beats(), starve_bound)) begin
        late++;
        if (late <= 10) begin
          fy_tb_log::error(name, $sformatf(
                           "real-time read of %0d beats took %0.1f cycles, starvation limit %0.0f (STARVE_BOUND %0d, RT_LIMIT %0d): %s",
                           reads[k].beats(), cycles, starvation_limit(reads[k].beats(),
                           starve_bound), starve_bound, rt_limit, reads[k].describe()));
        end
      end
    end
    if (counted == 0) fy_tb_log::error(name, "no real-time read completed");
    figure(name, $sformatf(
           "%0d real-time reads against the starvation limit (STARVE_BOUND %0d, RT_LIMIT %0d): %0d late, worst at %0.3f of its limit, %0d above %0.0f cycles",
           counted, starve_bound, rt_limit, late, worst_ratio, over_limit, LatencyLimit));
  endfunction
endclass

// REAL-TIME LATENCY UNDER LOAD
// Both general ports keep 48 random bursts of up to 16 beats offered or
// outstanding over the general pool, one write in three for the first half
// of the window and two writes in three for the second. The real-time
// port reads 1 to 16 beats at random points of its pages, at most two
// reads outstanding, with QOS_RATE 0x0080 and QOS_BURST 128, which keeps it
// within budget. The test checks that condition on the ARs it saw.
// Refresh is on and no switch runs.
// With reset settings the general ports issue 2-beat bursts with the same
// mix, up to 32 reads and 24 writes outstanding, for 3,000 cycles before the
// QoS writes. The real-time reads start 300 cycles after them, one AR
// presented at a time and paced to at most 96 + 0.49 (n - 1) beats in any
// n cycles, and every read is measured against its latency budget too.
// With one_bank set as well, the general ports issue single-beat bursts at
// random rows and columns of bank 0 of bank group 0 of channel 0, three
// writes in five on port 0 and three in ten on port 1 for the whole window,
// so the queue of channel 0 fills with row misses to one bank.
class fy_test_rt_latency extends fy_test_rt;
  localparam logic [AXI_ADDR_W-1:0] OneBankClear = 32'h0000_C1C0;  // bank, bank group, channel

  string name = "rt-latency";
  longint warmup = 3000;
  longint window = 30000;
  int unsigned general_depth = 48;
  bit one_bank = 0;

  // Samples in which both general ports had at least eight bursts offered
  // or outstanding. With one_bank set, both must have had eight accepted and
  // not yet answered, together at least a queue of them, and one of them an
  // address presented and not yet taken.
  int unsigned samples;
  int unsigned busy_samples;
  int unsigned accepted_sum[2];
  int unsigned held_samples[2];
  bit sampling;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 1000;
    void'($value$plusargs("rt_window=%d", window));
  endfunction

  function bit general_loaded();
    int unsigned accepted[2];
    bit held;
    if (!one_bank) return env.master[0].pending() >= 8 && env.master[1].pending() >= 8;
    held = 0;
    for (int port = 0; port < 2; port++) begin
      accepted[port] = env.master[port].in_flight.size();
      accepted_sum[port] += accepted[port];
      if (env.master[port].ar_current != null || env.master[port].aw_current != null) begin
        held_samples[port]++;
        held = 1;
      end
    end
    return accepted[0] >= 8 && accepted[1] >= 8 && accepted[0] + accepted[1] >= env.queue_depth
        && held;
  endfunction

  task sample_load();
    fork
      while (sampling) begin
        samples++;
        if (general_loaded()) busy_samples++;
        #200ns;
      end
    join_none
  endtask

  virtual task body();
    int first;
    int last;
    longint from_cycle;
    longint to_cycle;
    int unsigned refreshes[NUM_CHANNELS];
    int unsigned sre_before;
    int unsigned acts;
    int unsigned columns;
    fy_axi_txn measured[$];
    real share_sum;
    int share_windows;
    time from_time;
    time bucket_full_at;
    setup();
    saturate_ports();
    if (reset_settings) begin
      read_latency_budget();
      for (int port = 0; port < 2; port++) begin
        if (one_bank) begin
          pair_stream(port, port == 0 ? 40 : 70, PairReads, PairWrites, '0, 0, 1, OneBankClear);
        end else begin
          pair_stream(port, 67, PairReads, PairWrites);
        end
      end
      wait_cycles(warmup);
      program_rt_budget(bucket_full_at);
      pacer = new(PacerBurst, PacerRate);
      rt_stream(64, 1, 16, 0);
    end else begin
      program_rt_budget(bucket_full_at);
      for (int port = 0; port < 2; port++) general_stream(port, general_depth, 67);
      rt_stream(2, 1, 16, 300);
      wait_cycles(warmup);
    end

    first = rt_reads.size();
    from_cycle = mon.cycle();
    from_time = $time;
    foreach (refreshes[ch]) refreshes[ch] = env.device[ch].n_ref;
    sre_before = env.device[0].n_sre + env.device[1].n_sre;
    acts = env.device[0].n_act;
    columns = env.device[0].n_rd + env.device[0].n_wr;
    samples = 0;
    busy_samples = 0;
    accepted_sum = '{0, 0};
    held_samples = '{0, 0};
    sampling = 1;
    sample_load();
    wait_cycles(window / 2);
    for (int port = 0; port < 2 && !one_bank; port++) begin
      read_pct[port] = 33;
      pair_read_pct[port] = 33;
    end
    wait_cycles(window - window / 2);
    sampling = 0;
    to_cycle = mon.cycle();
    last = rt_reads.size();
    foreach (refreshes[ch]) refreshes[ch] = env.device[ch].n_ref - refreshes[ch];
    acts = env.device[0].n_act - acts;
    columns = env.device[0].n_rd + env.device[0].n_wr - columns;
    end_streams();

    for (int k = first; k < last; k++) measured.push_back(rt_reads[k]);
    check_within_budget(name, rt_reads, RtBudgetRate, RtBudgetBurst, bucket_full_at);
    report_latency(name, measured);
    if (reset_settings) check_latency_budget(name, measured);

    // Background reached, refresh ran, no switch
    share_sum = 0;
    share_windows = 0;
    for (longint unsigned w = longint'(from_time / env.model.share_window) + 1;
         w < longint'($time / env.model.share_window); w++) begin
      share_sum += env.model.window_share(RtPort, w);
      share_windows++;
    end
    figure(name, $sformatf(
           "background: utilization channel 0 %0.3f, channel 1 %0.3f, both general ports loaded in %0d of %0d samples, refreshes %0d and %0d, real-time share of the bytes %0.3f over %0d windows of %0t",
           env.device[0].utilization(from_cycle, to_cycle), env.device[1].utilization(from_cycle,
           to_cycle), busy_samples, samples, refreshes[0], refreshes[1],
           share_windows > 0 ? share_sum / share_windows : 0.0, share_windows,
           env.model.share_window));
    if (one_bank) begin
      figure(name, $sformatf(
             "channel 0: %0d ACTs for %0d column commands in the window", acts, columns));
      figure(name, $sformatf(
             "general ports: mean accepted %0.1f and %0.1f, address held in %0d and %0d of %0d samples",
             real'(accepted_sum[0]) / samples, real'(accepted_sum[1]) / samples, held_samples[0],
             held_samples[1], samples));
    end
    if (measured.size() < 100) begin
      fy_tb_log::error(name, $sformatf(
                       "only %0d real-time reads measured", measured.size()));
    end
    if (real'(busy_samples) < 0.9 * real'(samples)) begin
      fy_tb_log::error(name, "general ports not saturated through the window");
    end
    foreach (refreshes[ch]) begin
      if (refreshes[ch] == 0) begin
        fy_tb_log::error(name, $sformatf("no refresh on channel %0d", ch));
      end
    end
    if (env.device[0].n_sre + env.device[1].n_sre != sre_before) begin
      fy_tb_log::error(name, "self-refresh entered in the window");
    end
  endtask
endclass

// REAL-TIME LATENCY AGAINST BEAT COUNT
// The load and real-time budget of rt-latency, with single real-time reads
// of each length from 1 to 16 beats in random order, then reads of 32 and
// 64 beats, which are outside the limit and only checked for data.
// With reset settings the load is that of rt-latency at reset settings, the
// reads start 300 cycles after the QoS writes, each length comes ten times
// and no read is longer than 16 beats, since a longer one would change L.
class fy_test_rt_budget extends fy_test_rt;
  string name = "rt-budget";
  int reps = 6;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 1000;
  endfunction

  virtual task body();
    int order[$];
    fy_axi_txn by_beats[int][$];
    fy_axi_txn all_reads[$];
    fy_axi_txn every_read[$];
    fy_axi_txn txn;
    time bucket_full_at;
    setup();
    saturate_ports();
    if (reset_settings) begin
      reps = 10;
      read_latency_budget();
      for (int port = 0; port < 2; port++) pair_stream(port, 67, PairReads, PairWrites);
      wait_cycles(3000);
      program_rt_budget(bucket_full_at);
    end else begin
      program_rt_budget(bucket_full_at);
      for (int port = 0; port < 2; port++) general_stream(port, 48, 67);
      wait_cycles(3000);
    end

    for (int rep = 0; rep < reps; rep++) begin
      for (int beats = 1; beats <= 16; beats++) order.push_back(beats);
    end
    order.shuffle();
    if (!reset_settings) begin
      order.push_back(32);
      order.push_back(64);
      order.push_back(32);
      order.push_back(64);
    end
    foreach (order[k]) begin
      txn = rt_read(rt_page(k), order[k], reset_settings ? rt_id(k) : 6'h1);
      env.master[RtPort].submit(txn);
      env.master[RtPort].wait_done(txn);
      by_beats[order[k]].push_back(txn);
      every_read.push_back(txn);
      if (order[k] <= 16) all_reads.push_back(txn);
      #(fy_urand_range(50, 400) * 1ns);
    end
    end_streams();

    // Without reset settings, 117 cycles plus one per beat after the first
    // is printed for comparison. The limit is 300 cycles.
    foreach (by_beats[beats]) begin
      real worst;
      real sum;
      string note;
      int unsigned budget;
      int unsigned over;
      note = "limit 300";
      if (beats > 16) note = "outside the limit, data only";
      budget = reset_settings ? latency_budget(beats) : 117 + beats - 1;
      worst = 0;
      sum = 0;
      over = 0;
      foreach (by_beats[beats][k]) begin
        real cycles;
        cycles = latency_cycles(by_beats[beats][k]);
        sum += cycles;
        if (cycles > worst) worst = cycles;
        if (cycles > real'(budget)) over++;
      end
      figure(name, $sformatf(
             "%0d beats: worst %0.1f, mean %0.1f cycles over %0d reads (budget %0d, %0d above it, %s)",
             beats, worst, sum / by_beats[beats].size(), by_beats[beats].size(), budget, over,
             note));
    end
    check_within_budget(name, every_read, RtBudgetRate, RtBudgetBurst, bucket_full_at);
    report_latency(name, all_reads);
    if (reset_settings) check_latency_budget(name, all_reads);
  endtask
endclass

// REAL-TIME READ BEHIND A WRITE OF AN OVER-BUDGET PORT
// Port 0 streams writes with QOS_RATE 1/64 token per cycle and QOS_BURST 1,
// so it stays over budget. Port 1 streams reads within budget, which keeps
// the channels in the read phase. In each case port 0 writes one block, and
// once its B is seen the real-time port reads that block. The read must
// return the written data within the limit. A case counts as reached when
// the WR of the block came after the AR handshake of the read, that is, the
// read waited behind the write.
class fy_test_rt_behind_write extends fy_test_rt;
  int cases = 24;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 500;
  endfunction

  virtual task body();
    fy_axi_txn write_txn;
    fy_axi_txn read_txn;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    int unsigned reached;
    int unsigned wrong;
    real cycles;
    real worst;
    longint wr_at;
    longint w_beats_from;
    longint from_cycle;
    setup();
    saturate_ports();
    set_port_reg(0, REG_QOS_RATE, 32'h0004);
    set_port_reg(0, REG_QOS_BURST, 32'h0001);
    general_stream(0, 24, 0);
    general_stream(1, 48, 100);
    wait_cycles(3000);
    w_beats_from = env.device[0].n_wr + env.device[1].n_wr;
    from_cycle = mon.cycle();

    reached = 0;
    wrong = 0;
    worst = 0;
    for (int k = 0; k < cases; k++) begin
      addr = {16'(16'h0310 + k / 16), 2'(k), 5'(k >> 2), 1'(k % 2), 2'(k >> 1), 1'b0, 5'h0};
      watch.watch(addr);
      data = fy_random_data();
      env.write_block(0, addr, data, 6'h30, 0, 1);
      write_txn = env.last_txn;
      env.master[0].wait_done(write_txn);

      read_txn = rt_read(addr & ~32'hFFF, 1, 6'h31);
      read_txn.addr = addr;
      env.master[RtPort].submit(read_txn, 1);
      env.master[RtPort].wait_done(read_txn);

      cycles = latency_cycles(read_txn);
      if (cycles > worst) worst = cycles;
      wr_at = watch.first_wr_after(addr, 0);
      if (wr_at >= longint'(read_txn.t_addr)) reached++;
      if (read_txn.rresp[0] != RESP_OKAY || read_txn.rdata[0] !== data) begin
        wrong++;
        fy_tb_log::error("rt-behind-write", $sformatf(
                         "case %0d: RRESP %0d, data %s", k, read_txn.rresp[0],
                         read_txn.rdata[0] === data ? "as written" : "not the write's"));
      end
      if (cycles > LatencyLimit) begin
        fy_tb_log::error("rt-behind-write", $sformatf(
                         "case %0d: read took %0.1f cycles (B at %0t, AR at %0t, WR at %0t)", k,
                         cycles, write_txn.t_done, read_txn.t_addr, wr_at));
      end
      #(fy_urand_range(100, 1200) * 1ns);
    end
    figure("rt-behind-write", $sformatf(
           "%0d cases, %0d with the read waiting behind the write, worst latency %0.1f cycles (limit %0.0f), %0d wrong data, %0.4f WR per cycle on both channels",
           cases, reached, worst, LatencyLimit, wrong,
           real'(env.device[0].n_wr + env.device[1].n_wr - w_beats_from) / real'(mon.cycle() -
           from_cycle)));
    if (reached == 0) fy_tb_log::error("rt-behind-write", "no read waited behind its write");
    end_streams();
  endtask
endclass

// URGENCY PASSED TO THE WRITE THAT BLOCKS A REAL-TIME READ
// Each case works on one channel. Port 0 first fills 24 blocks in 24 rows of
// one bank, and once their WRs are out, reads back the first 12. These reads
// are row misses of one bank, served about one per tRAS plus tRP, so the
// channel stays in the read phase with reads eligible and few writes. Port 1
// has QOS_RATE 1/256 token per cycle and QOS_BURST 1, and first writes two
// blocks on the other channel, so it is over budget for the rest of the case.
// It then writes twelve blocks in twelve rows of a second bank and the block
// A in another row of that bank. Case 0 writes A alone, and case 3 writes A
// twice. Port 1 is admitted only while 29 entries are free (the over-budget
// margin beyond the real-time reserve of 16), so about 7 reads of port 0 are
// left when A enters the queue. Once the B of A is seen, port 0 reads the
// other 12 blocks, which it may queue up to the reserve, and ten cycles after
// their last AR the real-time port reads A.
// The read can only pass once A is written, and oldest-first service of the
// second bank would write A after twelve row misses, so the read meets the
// limit only when its urgency passes to the write of A. A case counts as
// reached when, at the AR handshake of the real-time read, the WR of A and
// of every older write of port 1 is still to come and at least eight reads
// of port 0 have no RD yet. +rt_thresh=0 +rt_queue_wait=0 leave the
// real-time read urgent, because a read admitted within budget is forcing
// from its admission, so they do not take away the urgency under test.
class fy_test_rt_inherit extends fy_test_rt;
  localparam int HotReads = 24;
  localparam int LateReads = 12;  // read after the B of A
  localparam int LateWait = 10;  // cycles from their last AR to the real-time AR
  localparam int OlderWrites = 12;
  localparam int MinPendingReads = 8;
  int cases = 4;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 100;
    void'($value$plusargs("rt_cases=%d", cases));
  endfunction

  // Waits until every block of blocks shows a WR, or reports it.
  task wait_written(string what, logic [AXI_ADDR_W-1:0] blocks[$], time limit);
    time started;
    int unsigned missing;
    started = $time;
    do begin
      #100ns;
      missing = 0;
      foreach (blocks[k]) if (watch.wr_count(blocks[k]) == 0) missing++;
    end while (missing > 0 && $time - started < limit);
    if (missing > 0) begin
      fy_tb_log::error("rt-inherit", $sformatf(
                       "%s: %0d blocks without WR after %0t", what, missing, limit));
    end
  endtask

  function int unsigned rd_pending_at(logic [AXI_ADDR_W-1:0] blocks[$], time t);
    int unsigned count;
    count = 0;
    foreach (blocks[k]) begin
      logic [BURST_ADDR_W-1:0] block;
      bit seen;
      block = blocks[k][AXI_ADDR_W-1:BURST_OFFSET_W];
      seen  = 0;
      if (watch.rd_times.exists(block)) begin
        foreach (watch.rd_times[block][n]) if (watch.rd_times[block][n] <= t) seen = 1;
      end
      if (!seen) count++;
    end
    return count;
  endfunction

  // Blocks with no WR up to t. The WRs of the older writes may still be
  // to come when the case ends.
  function int unsigned wr_pending_at(logic [AXI_ADDR_W-1:0] blocks[$], time t);
    int unsigned count;
    longint first;
    count = 0;
    foreach (blocks[k]) begin
      first = watch.first_wr_after(blocks[k], 0);
      if (first < 0 || first > longint'(t)) count++;
    end
    return count;
  endfunction

  virtual task body();
    logic [AXI_ADDR_W-1:0] hot[$];
    logic [AXI_ADDR_W-1:0] older[$];
    logic [AXI_ADDR_W-1:0] addr;
    fy_axi_txn reads[$];
    fy_axi_txn writes[$];
    fy_axi_txn write_txn;
    fy_axi_txn read_txn;
    fy_axi_txn txn;
    int unsigned reached;
    int unsigned hot_pending;
    int unsigned older_pending;
    int unsigned older_count;
    int channel;
    int hot_group;
    int hot_bank;
    real cycles;
    real worst;
    longint wr_at;
    time started;

    if (!is_p3rt()) begin
      fy_tb_log::error("rt-inherit", "needs the real-time port of P3RT");
      return;
    end
    env.bringup();
    start_monitor();
    ensure_sp0();
    watch = new(env);
    watch.run();
    program_display();
    saturate_ports();
    set_port_reg(1, REG_QOS_RATE, 32'h0001);
    set_port_reg(1, REG_QOS_BURST, 32'h0001);
    figure("rt-inherit", $sformatf(
           "URGENCY.THRESH %0d, URGENCY.QUEUE_WAIT %0d, ARUSER %0d", urgency_thresh, queue_wait,
           rt_deadline));

    reached = 0;
    worst = 0;
    for (int k = 0; k < cases; k++) begin
      channel = k % 2;
      hot_group = $urandom % 4;
      hot_bank = $urandom % 4;
      older_count = (k == 0) ? 0 : OlderWrites;
      hot.delete();
      older.delete();
      reads.delete();
      writes.delete();

      // Rows of one bank filled, then the first half read back by port 0
      for (int j = 0; j < HotReads; j++) begin
        addr = {16'(32'h0400 + 64 * k + j), 2'(hot_bank), 5'($urandom), 1'(channel),
                2'(hot_group), 1'($urandom), 5'h0};
        hot.push_back(addr);
        watch.watch(addr);
        env.write_block(0, addr, fy_random_data(), 6'h24, 0);
        writes.push_back(env.last_txn);
      end
      foreach (writes[j]) env.master[0].wait_done(writes[j]);
      wait_written($sformatf("case %0d fill", k), hot, 40us);
      writes.delete();
      for (int j = 0; j < HotReads - LateReads; j++) begin
        env.read_block(0, hot[j], txn, AXI_ID_W'(6'h28 + j % 4), 0);
        reads.push_back(txn);
      end
      started = $time;
      while (!reads[$].addr_done && $time - started < 10us) @(negedge env.axi_vif[0].aclk);
      wait_cycles(40);

      // Two writes on the other channel spend the tokens of port 1, then the
      // older writes and the write of A, all in the next bank group
      for (int j = 0; j < 2; j++) begin
        addr = {16'(32'h0700 + 2 * k + j), 2'(hot_bank), 5'($urandom), 1'(1 - channel),
                2'(hot_group), 1'($urandom), 5'h0};
        env.write_block(1, addr, fy_random_data(), 6'h2B, 0);
        writes.push_back(env.last_txn);
      end
      for (int j = 0; j <= older_count; j++) begin
        addr = {16'(32'h0600 + 16 * k + j), 2'(hot_bank), 5'($urandom), 1'(channel),
                2'(hot_group + 1), 1'($urandom), 5'h0};
        watch.watch(addr);
        if (j < older_count) older.push_back(addr);
        if (j == older_count && k % 4 == 3) begin
          env.write_block(1, addr, fy_random_data(), 6'h2C, 0);
          writes.push_back(env.last_txn);
        end
        env.write_block(1, addr, fy_random_data(), 6'h2C, 0);
        writes.push_back(env.last_txn);
      end
      write_txn = writes[$];
      env.master[1].wait_done(write_txn);

      // Rest of the reads of port 0 once A is queued
      for (int j = HotReads - LateReads; j < HotReads; j++) begin
        env.read_block(0, hot[j], txn, AXI_ID_W'(6'h28 + j % 4), 0);
        reads.push_back(txn);
      end
      started = $time;
      while (!reads[$].addr_done && $time - started < 10us) @(negedge env.axi_vif[0].aclk);
      wait_cycles(LateWait);

      // Real-time read of A
      read_txn = rt_read(addr & ~32'hFFF, 1, 6'h2D);
      read_txn.addr = addr;
      env.master[RtPort].submit(read_txn, 1);
      env.master[RtPort].wait_done(read_txn);
      foreach (reads[j]) env.master[0].wait_done(reads[j]);
      foreach (writes[j]) env.master[1].wait_done(writes[j]);

      // Situation at the AR handshake, latency and data
      cycles = latency_cycles(read_txn);
      if (cycles > worst) worst = cycles;
      wr_at = watch.first_wr_after(addr, 0);
      hot_pending = rd_pending_at(hot, read_txn.t_addr);
      older_pending = wr_pending_at(older, read_txn.t_addr);
      figure("rt-inherit", $sformatf(
             "case %0d: channel %0d, %0d reads of port 0 and %0d of %0d older writes of port 1 pending at the AR, WR of A %0.1f cycles after the AR, latency %0.1f cycles (limit %0.0f)",
             k, channel, hot_pending, older_pending, older_count,
             real'(wr_at - longint'(read_txn.t_addr)) / (CclkPeriodNs[0] * 1000.0), cycles,
             LatencyLimit));
      if (wr_at > longint'(read_txn.t_addr) && hot_pending >= MinPendingReads &&
          older_pending == older_count) begin
        reached++;
      end else begin
        fy_tb_log::error("rt-inherit", $sformatf(
                         "case %0d not reached: WR of A at %0d, AR at %0t, %0d reads and %0d of %0d older writes pending",
                         k, wr_at, read_txn.t_addr, hot_pending, older_pending, older_count));
      end
      if (read_txn.rresp[0] != RESP_OKAY || read_txn.rdata[0] !== write_txn.wdata[0]) begin
        fy_tb_log::error("rt-inherit", $sformatf(
                         "case %0d: RRESP %0d, data %s", k, read_txn.rresp[0],
                         read_txn.rdata[0] === write_txn.wdata[0] ? "as written" : "not the write's"));
      end
      if (cycles > LatencyLimit) begin
        fy_tb_log::error("rt-inherit", $sformatf(
                         "case %0d: real-time read behind a write took %0.1f cycles (limit %0.0f), AR at %0t",
                         k, cycles, LatencyLimit, read_txn.t_addr));
      end
      wait_written($sformatf("case %0d older writes", k), older, 40us);
      #(fy_urand_range(200, 800) * 1ns);
    end
    figure("rt-inherit", $sformatf(
           "%0d cases, %0d reached, worst latency %0.1f cycles (limit %0.0f)", cases, reached,
           worst, LatencyLimit));
  endtask
endclass

// PREFETCH WATERMARK BEFORE A SWITCH
// RT_PREFETCH.WATERMARK is 0x80 and TIMEOUT 3000 cycles. Four switches:
//   port busy and level low for 1500 cycles, then at the watermark: SRE must
//     follow the rise of the level, before the timeout,
//   port idle with the level low: no wait,
//   port in reset with the level low: no wait,
//   port busy and the level held low: SRE no earlier than the timeout after
//     the command, and STATUS.WM_TIMEOUT set.
// Busy means two real-time reads outstanding without pause. No wait means
// SRE within half the timeout.
class fy_test_rt_watermark extends fy_test_rt;
  logic [7:0] watermark = 8'h80;
  int unsigned timeout = 3000;
  int unsigned hold = 1500;
  int unsigned busy_depth = 6;
  int unsigned busy_ar_gap = 0;
  bit watch_idle;  // count idle cycles of the real-time port
  longint watch_from;  // up to the first SRE after this cycle
  int unsigned idle_cycles;

  // +wm_depth and +wm_ar_gap override the busy streams, to see the idle
  // check fire (+wm_depth=2 +wm_ar_gap=30 leaves idle windows).
  function new(fy_tb_env env);
    super.new(env);
    min_checked = 100;
    void'($value$plusargs("wm_depth=%d", busy_depth));
    void'($value$plusargs("wm_ar_gap=%d", busy_ar_gap));
  endfunction

  // An idle real-time port ends the wait, so the busy cases are valid only
  // while the port holds a read or drives ARVALID in every aclk cycle.
  task idle_monitor();
    fork
      forever begin
        @(negedge env.axi_vif[RtPort].aclk);
        if (watch_idle && env.axi_vif[RtPort].aresetn === 1'b1 &&
            env.master[RtPort].reads_out == 0 && env.axi_vif[RtPort].arvalid !== 1'b1 &&
            first_sre_after(watch_from) < 0) begin
          idle_cycles++;
        end
      end
    join_none
  endtask

  task start_idle_count();
    idle_cycles = 0;
    watch_from  = mon.cycle();
    watch_idle  = 1;
  endtask

  task check_busy(string what);
    watch_idle = 0;
    if (idle_cycles != 0) begin
      fy_tb_log::error("rt-watermark", $sformatf(
                       "%s: real-time port idle in %0d aclk cycles of the wait", what, idle_cycles));
    end
  endtask

  task check_timeout_bit(string what, bit expected);
    logic [31:0] status;
    read_status(status);
    if (((status & StatusWmTimeout) != 0) != expected) begin
      fy_tb_log::error("rt-watermark", $sformatf(
                       "%s: STATUS.WM_TIMEOUT %0b, expected %0b (STATUS %08h)", what,
                       (status & StatusWmTimeout) != 0, expected, status));
    end
  endtask

  task no_wait_case(string what, int sp);
    longint cmd;
    longint sre;
    write_switch(sp, cmd);
    wait_switch_done(sp, 100us);
    sre = first_sre_after(cmd);
    figure("rt-watermark", $sformatf("%s: SRE %0d cycles after the command", what, sre - cmd));
    if (sre < 0) fy_tb_log::error("rt-watermark", $sformatf("%s: no SRE", what));
    else if (sre - cmd >= longint'(timeout / 2)) begin
      fy_tb_log::error("rt-watermark", $sformatf(
                       "%s: switch waited %0d cycles for the watermark", what, sre - cmd));
    end
    check_timeout_bit(what, 0);
  endtask

  virtual task body();
    longint cmd;
    longint raised;
    longint sre;
    logic [31:0] value;
    setup();
    env.reg_write(RegRtPrefetch, {16'(timeout), 8'h0, watermark});
    env.reg_read(RegRtPrefetch, value);
    if (value !== {16'(timeout), 8'h0, watermark}) begin
      fy_tb_log::error("rt-watermark", $sformatf("RT_PREFETCH reads %08h", value));
    end
    env.master[RtPort].r_ready_pct = 100;

    // The busy streams keep six reads offered with no AR gap. With the
    // default gap, every read could complete while the next AR was held
    // back, and such an idle window legally ends the wait.
    env.master[RtPort].ar_gap_pct = busy_ar_gap;
    idle_monitor();

    // Busy, level reaches the watermark
    env.rt_level = 8'h20;
    rt_stream(busy_depth, 1, 8, 0);
    wait_cycles(500);
    start_idle_count();
    write_switch(1, cmd);
    wait_cycles(hold);
    check_busy("busy port");
    if (env.master[RtPort].pending() == 0) fy_tb_log::error("rt-watermark", "real-time port idle");
    if (first_sre_after(cmd) >= 0) begin
      fy_tb_log::error("rt-watermark", "SRE before the level reached the watermark");
    end
    raised = mon.cycle();
    env.rt_level = watermark;
    wait_switch_done(1, 100us);
    sre = first_sre_after(cmd);
    figure("rt-watermark", $sformatf(
           "busy port, level at the watermark %0d cycles after the command: SRE %0d cycles after the command",
           raised - cmd, sre - cmd));
    if (sre < raised || sre - cmd >= longint'(timeout)) begin
      fy_tb_log::error("rt-watermark", $sformatf(
                       "busy port: SRE at %0d, level raised at %0d, command at %0d", sre, raised, cmd
                       ));
    end
    check_timeout_bit("busy port, level reached", 0);
    end_streams();

    // Idle
    env.rt_level = 8'h10;
    #2us;
    no_wait_case("idle port", 0);

    // In reset, with reads in flight when it starts
    rt_stream(busy_depth, 1, 8, 0);
    wait_cycles(500);
    env.axi_vif[RtPort].aresetn = 1'b0;
    no_wait_case("port in reset", 1);
    #200ns;
    env.axi_vif[RtPort].aresetn = 1'b1;
    wait_cycles(500);

    // Busy, level held low
    start_idle_count();
    write_switch(0, cmd);
    wait_switch_done(0, 200us);
    check_busy("level held low");
    sre = first_sre_after(cmd);
    figure("rt-watermark", $sformatf(
           "busy port, level held low: SRE %0d cycles after the command (timeout %0d)", sre - cmd,
           timeout));
    if (sre < 0 || sre - cmd < longint'(timeout)) begin
      fy_tb_log::error("rt-watermark", $sformatf(
                       "level held low: SRE %0d cycles after the command, before the timeout %0d",
                       sre - cmd, timeout));
    end
    check_timeout_bit("level held low", 1);
    if (env.master[RtPort].pending() == 0) fy_tb_log::error("rt-watermark", "real-time port idle");
    end_streams();
  endtask
endclass

// CONTROLLER RESET WITH ACKNOWLEDGED WRITES STILL QUEUED
// Port 1 streams reads, so writes wait in the queue below the high
// watermark. Port 0 writes twelve blocks and, once every B is seen, the
// controller is reset while some of them have no WR yet. The block must
// initialize the device again (PHY_REQ_INIT), end every transaction accepted
// before the reset with SLVERR, and serve new writes and reads. The lost
// blocks are read back, and the model must take their content as undefined.
class fy_test_ctrl_reset_writes extends fy_test_rt;
  int rounds = 3;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 200;
  endfunction

  // The scoreboard holds every answer of a transaction hit by the reset to
  // SLVERR, unless the port showed it by the second aclk edge after the fall.
  function void check_hit(fy_axi_txn txn, time t_fall);
    if (txn.addr_done && txn.t_addr <= t_fall && !txn.aborted && !txn.ctrl_reset_hit) begin
      fy_tb_log::error("ctrl-reset-writes", $sformatf(
                       "transaction outstanding at the reset not marked as hit: %s",
                       txn.describe()));
    end
  endfunction

  virtual task body();
    logic [AXI_ADDR_W-1:0] blocks[$];
    logic [AXI_DATA_W-1:0] values[$];
    fy_axi_txn writes[$];
    fy_axi_txn open_txns[$];
    fy_axi_txn txn;
    int unsigned init_before[NUM_CHANNELS];
    int unsigned queued;
    int unsigned reached;
    int unsigned undefined_reads;
    longint unsigned defined_before;
    time started;
    time t_fall;
    setup();
    saturate_ports();
    general_stream(1, 48, 100);
    if (is_p3rt()) rt_stream(2, 1, 16, 200);
    wait_cycles(2000);
    reached = 0;
    for (int round = 0; round < rounds; round++) begin
      blocks.delete();
      values.delete();
      writes.delete();
      for (int k = 0; k < 12; k++) begin
        blocks.push_back({16'(16'h0320 + round), 2'(k), 5'(k), 1'(k % 2), 2'(k >> 2), 1'b0, 5'h0});
        values.push_back(fy_random_data());
        watch.watch(blocks[k]);
        env.write_block(0, blocks[k], values[k], 6'h20, 0, 1);
        writes.push_back(env.last_txn);
      end
      foreach (writes[k]) env.master[0].wait_done(writes[k]);
      queued = 0;
      foreach (blocks[k]) if (watch.wr_count(blocks[k]) == 0) queued++;
      reached += queued;

      // Reset with everything accepted so far outstanding
      open_txns.delete();
      for (int port = 0; port < env.num_ports; port++) begin
        foreach (env.master[port].in_flight[k]) open_txns.push_back(env.master[port].in_flight[k]);
      end
      foreach (init_before[ch]) init_before[ch] = env.device[ch].n_init;
      fy_tb_log::info("ctrl-reset-writes", $sformatf(
                      "round %0d: cresetn low with %0d of 12 acknowledged writes not yet issued, %0d transactions outstanding",
                      round, queued, open_txns.size()));
      t_fall = $time;
      env.ctrl_reset_assert();
      #(fy_urand_range(100, 800) * 1ns);
      env.rst_vif.cresetn = 1'b1;

      started = $time;
      while (env.ctrl_in_init && $time - started < env.init_timeout) #100ns;
      foreach (init_before[ch]) begin
        if (env.device[ch].n_init == init_before[ch]) begin
          fy_tb_log::error("ctrl-reset-writes", $sformatf(
                           "round %0d: no PHY initialize request on channel %0d", round, ch));
        end
      end
      foreach (open_txns[k]) env.master[open_txns[k].port].wait_done(open_txns[k]);
      foreach (open_txns[k]) check_hit(open_txns[k], t_fall);

      // Lost blocks read back: any data, OKAY, nothing the model can compare
      defined_before = env.model.bytes_defined;
      undefined_reads = 0;
      foreach (blocks[k]) begin
        env.read_block(1, blocks[k], txn, 6'h21, 0, 1);
        env.master[1].wait_done(txn);
        if (txn.rresp[0] != RESP_OKAY) begin
          fy_tb_log::error("ctrl-reset-writes", $sformatf(
                           "read of a lost block: RRESP %0d", txn.rresp[0]));
        end
        if (txn.rdata[0] !== values[k]) undefined_reads++;
      end
      figure("ctrl-reset-writes", $sformatf(
             "round %0d: %0d acknowledged writes queued at the reset, %0d of 12 lost blocks read back other data",
             round, queued, undefined_reads));

      // New data written and read back on every port
      for (int k = 0; k < 12; k++) begin
        values[k] = fy_random_data();
        env.write_block(0, blocks[k], values[k], 6'h22, 1, 1);
        if (is_p3rt()) begin
          txn = rt_read(blocks[k] & ~32'hFFF, 1, 6'h23);
          txn.addr = blocks[k];
          env.master[RtPort].submit(txn, 1);
          env.master[RtPort].wait_done(txn);
        end else begin
          env.read_block(1, blocks[k], txn, 6'h23, 1, 1);
        end
        if (txn.rresp[0] != RESP_OKAY || txn.rdata[0] !== values[k]) begin
          fy_tb_log::error("ctrl-reset-writes", $sformatf(
                           "round %0d block %0d after the reset: RRESP %0d, data %s", round, k,
                           txn.rresp[0], txn.rdata[0] === values[k] ? "as written" : "differs"));
        end
      end
      fill_pages(rt_pages);
      if (env.model.bytes_defined - defined_before == 0) begin
        fy_tb_log::error("ctrl-reset-writes", "nothing compared after the reset");
      end
    end
    if (reached == 0) begin
      fy_tb_log::error("ctrl-reset-writes", "no acknowledged write was queued at a reset");
    end
    end_streams();
  endtask
endclass

// HANDSHAKES WHILE CCLK IS STOPPED
// Every aclk edge of every port is sorted by the state of the clock
// generator at that edge. Handshakes are taken from the flags the interface
// registers at the edge, read at the falling edge after it as the agents
// read them. VALIDs driven by the agents are sampled at the rising edge.
class fy_clkstop_watch;
  fy_tb_env env;

  // STOP INTERVALS
  realtime stop_start[$];
  realtime stop_end[$];  // 0 while the stop lasts

  // COUNTS WITH CCLK STOPPED, SINCE THE LAST CLEAR
  int unsigned aw[MAX_PORTS];
  int unsigned w[MAX_PORTS];
  int unsigned ar[MAX_PORTS];
  int unsigned b[MAX_PORTS];
  int unsigned r[MAX_PORTS];
  int unsigned response_shown[MAX_PORTS];  // cycles with BVALID or RVALID high
  realtime release_at[MAX_PORTS];  // aresetn rose with cclk stopped, 0 if not
  int unsigned after_release[MAX_PORTS];  // handshakes from that release to the restart

  // WAKE
  realtime first_valid_at;  // first edge with a VALID
  realtime wake_at;  // first rise of wake_o
  realtime wake_fell_at;
  int unsigned wake_drops;  // falls of wake_o after wake_at, cclk still stopped

  function new(fy_tb_env env);
    this.env = env;
    clear();
  endfunction

  function void clear();
    foreach (aw[p]) begin
      aw[p] = 0;
      w[p] = 0;
      ar[p] = 0;
      b[p] = 0;
      r[p] = 0;
      response_shown[p] = 0;
      release_at[p] = 0;
      after_release[p] = 0;
    end
    first_valid_at = 0;
    wake_at = 0;
    wake_fell_at = 0;
    wake_drops = 0;
  endfunction

  function bit stopped_at(realtime t);
    for (int k = stop_start.size() - 1; k >= 0; k--) begin
      if (t >= stop_start[k] && (stop_end[k] == 0 || t < stop_end[k])) return 1;
      if (stop_end[k] != 0 && t >= stop_end[k]) return 0;
    end
    return 0;
  endfunction

  function bit stopped_now();
    return stop_end.size() > 0 && stop_end[$] == 0;
  endfunction

  function realtime last_restart();
    return (stop_end.size() > 0) ? stop_end[$] : 0;
  endfunction

  function int unsigned handshakes(int port);
    return aw[port] + w[port] + ar[port] + b[port] + r[port];
  endfunction

  function void port_edge(int port);
    virtual fy_axi_if vif;
    realtime t;
    int unsigned taken;
    vif = env.axi_vif[port];
    t = vif.edge_time_q;
    if (!stopped_at(t)) return;
    if (vif.aw_fire === 1'b1) aw[port]++;
    if (vif.w_fire === 1'b1) w[port]++;
    if (vif.ar_fire === 1'b1) ar[port]++;
    if (vif.b_fire === 1'b1) b[port]++;
    if (vif.r_fire === 1'b1) r[port]++;
    taken = int'(vif.aw_fire === 1'b1) + int'(vif.w_fire === 1'b1) + int'(vif.ar_fire === 1'b1) +
        int'(vif.b_fire === 1'b1) + int'(vif.r_fire === 1'b1);
    if (release_at[port] != 0 && t > release_at[port]) after_release[port] += taken;
    if (vif.bvalid === 1'b1 || vif.rvalid === 1'b1) response_shown[port]++;
  endfunction

  function void valid_edge(int port);
    virtual fy_axi_if vif;
    vif = env.axi_vif[port];
    if (first_valid_at != 0 || !stopped_now() || vif.aresetn !== 1'b1) return;
    if (vif.awvalid === 1'b1 || vif.wvalid === 1'b1 || vif.arvalid === 1'b1) begin
      first_valid_at = $realtime;
    end
  endfunction

  task run();
    fork
      forever begin
        @(negedge env.clk_vif.running);
        stop_start.push_back($realtime);
        stop_end.push_back(0);
      end
      forever begin
        @(posedge env.clk_vif.running);
        if (stopped_now()) stop_end[$] = $realtime;
      end
      forever begin
        @(posedge env.clk_vif.wake);
        if (stopped_now() && wake_at == 0) wake_at = $realtime;
      end
      forever begin
        @(negedge env.clk_vif.wake);
        if (stopped_now() && wake_at != 0) begin
          wake_drops++;
          if (wake_fell_at == 0) wake_fell_at = $realtime;
        end
      end
    join_none
    for (int port = 0; port < env.num_ports; port++) begin
      automatic int p = port;
      fork
        forever begin
          @(negedge env.axi_vif[p].aclk);
          port_edge(p);
        end
        forever begin
          @(posedge env.axi_vif[p].aclk);
          valid_edge(p);
        end
        forever begin
          @(posedge env.axi_vif[p].aresetn);
          if (stopped_now()) release_at[p] = $realtime;
        end
      join_none
    end
  endtask
endclass

// Frame of the tests that offer port traffic while cclk is stopped in
// self-refresh. The clock generator restarts cclk restart_ns after wake_o
// rises, as a relocking PLL would, so the ports take traffic into their
// buffers with no controller clock for that long. SR_IDLE is 1500 cycles.
class fy_test_clkstop extends fy_test_rt;
  localparam logic [31:0] StatusSelfRefresh = 32'h10;
  localparam logic [AXI_ADDR_W-1:0] ReadBase = 32'h0340_0000;  // two pages filled at the start
  localparam logic [AXI_ADDR_W-1:0] WriteBase = 32'h0350_0000;  // a page per round and port
  localparam int RtBeats = 4;
  localparam time WakeLimit = 4 * 3128ps;  // four aclk cycles

  // CROSSING FIFO DEPTHS
  localparam int unsigned StoppedArDepth = 16;
  localparam int unsigned StoppedAwDepth = 16;
  localparam int unsigned StoppedWDepth = 8;
  localparam int unsigned StoppedRtDepth = 16;

  int unsigned restart_ns = 2000;
  fy_clkstop_watch stop_watch;
  int unsigned srx_before[NUM_CHANNELS];
  realtime stopped_at;
  realtime running_at;
  fy_axi_txn offered[$];  // traffic of the current round

  function new(fy_tb_env env);
    super.new(env);
    void'($value$plusargs("clk_restart_ns=%d", restart_ns));
  endfunction

  task prepare();
    env.clk_restart_ns = int'(restart_ns);
    env.bringup();
    start_monitor();
    ensure_sp0();
    if (is_p3rt()) program_display();
    stop_watch = new(env);
    stop_watch.run();
    env.fill(ReadBase, 8192);
    env.reg_write(RegSrIdleCycles, 32'd1500);
  endtask

  // Both channels in self-refresh and cclk held by the clock generator.
  task wait_stopped(string name, int round, output bit ok);
    time waited;
    waited = 0;
    while (!(env.device[0].self_refresh && env.device[1].self_refresh &&
             env.clk_vif.running === 1'b0) && waited < 100us) begin
      #50ns;
      waited += 50ns;
    end
    ok = env.clk_vif.running === 1'b0 && env.device[0].self_refresh &&
        env.device[1].self_refresh;
    if (!ok) begin
      fy_tb_log::error(name, $sformatf(
                       "round %0d: cclk not stopped in self-refresh within 100 us (self-refresh %0b %0b)",
                       round, env.device[0].self_refresh, env.device[1].self_refresh));
      return;
    end
    stopped_at = (stop_watch.stop_start.size() > 0) ? stop_watch.stop_start[$] : $realtime;
    foreach (srx_before[ch]) srx_before[ch] = env.device[ch].n_srx;
    stop_watch.clear();
    offered.delete();
  endtask

  // Pause with cclk stopped and nothing offered, in which wake_o must stay low.
  task quiet_pause(string name, int round);
    #(fy_urand_range(100, 500) * 1ns);
    if (stop_watch.wake_at != 0 || env.clk_vif.running !== 1'b0) begin
      fy_tb_log::error(name, $sformatf(
                       "round %0d: wake_o rose or cclk ran with no wake source", round));
    end
  endtask

  task wait_running(string name, int round, time limit);
    time waited;
    waited = 0;
    while (env.clk_vif.running !== 1'b1 && waited < limit) begin
      #10ns;
      waited += 10ns;
    end
    running_at = (env.clk_vif.running === 1'b1) ? stop_watch.last_restart() : 0;
    if (running_at == 0) begin
      fy_tb_log::error(name, $sformatf("round %0d: cclk did not run within %0t", round, limit));
    end
  endtask

  // wake_o rises within four aclk cycles of the first VALID and stays up
  // until cclk runs.
  function void check_wake(string name, int round);
    if (stop_watch.first_valid_at == 0) begin
      fy_tb_log::error(name, $sformatf("round %0d: no VALID seen with cclk stopped", round));
    end
    if (stop_watch.wake_at == 0) begin
      fy_tb_log::error(name, $sformatf("round %0d: wake_o did not rise with cclk stopped", round));
      return;
    end
    if (stop_watch.first_valid_at != 0 &&
        stop_watch.wake_at > stop_watch.first_valid_at + WakeLimit) begin
      fy_tb_log::error(name, $sformatf(
                       "round %0d: wake_o rose %0.1f ns after the first VALID, limit %0.1f ns",
                       round, (stop_watch.wake_at - stop_watch.first_valid_at) / 1ns,
                       WakeLimit / 1ns));
    end
    if (stop_watch.wake_drops > 0) begin
      fy_tb_log::error(name, $sformatf(
                       "round %0d: wake_o fell %0d times with cclk stopped, first at %0t",
                       round, stop_watch.wake_drops, stop_watch.wake_fell_at));
    end
    if (running_at != 0 && running_at < stop_watch.wake_at + real'(restart_ns) * 1ns) begin
      fy_tb_log::error(name, $sformatf(
                       "round %0d: cclk ran %0.1f ns after wake_o, before the restart delay",
                       round, (running_at - stop_watch.wake_at) / 1ns));
    end
  endfunction

  // No response can be formed without cclk, and everything before the stop
  // was complete.
  function void check_no_response(string name, int round, int port);
    if (stop_watch.b[port] + stop_watch.r[port] + stop_watch.response_shown[port] > 0) begin
      fy_tb_log::error(name, $sformatf(
                       "round %0d: port %0d showed responses with cclk stopped (B %0d, R %0d, cycles with a VALID %0d)",
                       round, port, stop_watch.b[port], stop_watch.r[port],
                       stop_watch.response_shown[port]));
    end
  endfunction

  function void check_srx(string name, int round);
    foreach (srx_before[ch]) begin
      if (env.device[ch].n_srx == srx_before[ch]) begin
        fy_tb_log::error(name, $sformatf(
                         "round %0d: channel %0d served traffic without SRX", round, ch));
      end
    end
  endfunction

  // WREADY stays low while no accepted burst has beats left, so every W beat
  // of a burst comes at an edge after its AW.
  function void check_write(string name, fy_axi_txn txn);
    if (txn.aborted) return;
    if (txn.bresp != RESP_OKAY) begin
      fy_tb_log::error(name, $sformatf("BRESP %0d: %s", txn.bresp, txn.describe()));
    end
    foreach (txn.t_beat[k]) begin
      if (txn.t_beat[k] <= txn.t_addr) begin
        fy_tb_log::error(name, $sformatf(
                         "W beat %0d taken at %0t, not after its AW at %0t: %s", k, txn.t_beat[k],
                         txn.t_addr, txn.describe()));
        break;
      end
    end
  endfunction

  function void check_read(string name, fy_axi_txn txn);
    if (txn.aborted) return;
    foreach (txn.rresp[k]) begin
      if (txn.rresp[k] != RESP_OKAY) begin
        fy_tb_log::error(name, $sformatf(
                         "RRESP %0d on beat %0d: %s", txn.rresp[k], k, txn.describe()));
        break;
      end
    end
  endfunction

  function fy_axi_txn pool_read(int port, int beats, logic [AXI_ID_W-1:0] id);
    fy_axi_txn txn;
    txn = new();
    txn.write = 0;
    txn.id = id;
    txn.len = AXI_LEN_W'(beats - 1);
    txn.addr = ReadBase + 32'($urandom % 2) * 32'h1000 + 32'(fy_urand_range(0, 128 - beats) * 32);
    txn.user = AXI_USER_W'(env.read_only[port] ? rt_deadline : 0);
    return txn;
  endfunction

  // Two-beat write of slot k of the page of round and port.
  function fy_axi_txn page_write(int round, int port, int k, logic [AXI_ID_W-1:0] id);
    fy_axi_txn txn;
    txn = new();
    txn.write = 1;
    txn.id = id;
    txn.len = 1;
    txn.addr = WriteBase + 32'(round) * 32'h1_0000 + 32'(port) * 32'h1000 + 32'(k) * 64;
    txn.fill_payload(0);
    return txn;
  endfunction

  task submit(int port, fy_axi_txn txn, bit first = 0);
    env.master[port].submit(txn, first);
    offered.push_back(txn);
  endtask

  task wait_offered();
    foreach (offered[k]) env.master[offered[k].port].wait_done(offered[k]);
  endtask

  // Every write of the round read back through another port, two beats a
  // read. The scoreboard compares the data.
  task read_back(int round);
    fy_axi_txn reads[$];
    fy_axi_txn txn;
    foreach (offered[k]) begin
      if (!offered[k].write || !offered[k].addr_done) continue;
      txn = new();
      txn.write = 0;
      txn.id = 6'h13;
      txn.addr = offered[k].addr;
      txn.len = offered[k].len;
      env.master[(offered[k].port + 1) % env.num_ports].submit(txn);
      reads.push_back(txn);
    end
    foreach (reads[k]) begin
      env.master[reads[k].port].wait_done(reads[k]);
      check_read($sformatf("read-back %0d", round), reads[k]);
    end
  endtask
endclass

// PORT TRAFFIC WHILE CCLK IS STOPPED IN SELF-REFRESH
// Once both channels are in self-refresh and cclk has stopped, every general
// port is offered 72 single-beat reads and 40 two-beat writes, more than it
// may hold outstanding. The real-time port of P3RT is offered 12 reads of
// four beats in the first round, where RT_LIMIT stops it at 8, and 24 reads
// of one beat in the second, where 16 waiting ARs stop it first. The ports
// start at random points within 600 ns. With cclk stopped every general
// port must take exactly 16 AR, 16 AW and 8 W, the real-time port exactly
// the number above, and no port may show a B or R.
// wake_o must rise, stay up until cclk runs, both channels must leave
// self-refresh, and every read and write must complete with the right data.
class fy_test_clkstop_traffic extends fy_test_clkstop;
  int rounds = 2;
  int unsigned reads_offered = MAX_READS + 8;
  int unsigned writes_offered = MAX_WRITES + 8;
  int unsigned rt_reads_offered = 12;
  int rt_beats = RtBeats;
  int unsigned ports_started;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 600;
  endfunction

  task offer(int round, int port);
    if (env.read_only[port]) begin
      for (int k = 0; k < int'(rt_reads_offered); k++) begin
        submit(port, pool_read(port, rt_beats, AXI_ID_W'(k % 4)));
      end
    end else begin
      for (int k = 0; k < int'(writes_offered); k++) begin
        submit(port, page_write(round, port, k, AXI_ID_W'(k % 4)));
      end
      for (int k = 0; k < int'(reads_offered); k++) begin
        submit(port, pool_read(port, 1, AXI_ID_W'(8 + k % 8)));
      end
    end
    ports_started++;
  endtask

  function void check_count(int round, int port, string kind, int unsigned taken,
                            int unsigned expected);
    if (taken != expected) begin
      fy_tb_log::error("clkstop-traffic", $sformatf(
                       "round %0d: port %0d took %0d %s with cclk stopped, expected exactly %0d",
                       round, port, taken, kind, expected));
    end
  endfunction

  function void check_counts(int round, int port);
    int unsigned expected;
    check_no_response("clkstop-traffic", round, port);
    if (env.read_only[port]) begin
      expected = rt_limit / rt_beats;
      if (expected > StoppedRtDepth) expected = StoppedRtDepth;
      if (expected > rt_reads_offered) expected = rt_reads_offered;
      check_count(round, port, $sformatf("real-time AR of %0d beats (RT_LIMIT %0d)", rt_beats,
                                         rt_limit), stop_watch.ar[port], expected);
      return;
    end
    check_count(round, port, "AR", stop_watch.ar[port], StoppedArDepth);
    check_count(round, port, "AW", stop_watch.aw[port], StoppedAwDepth);
    check_count(round, port, "W beats", stop_watch.w[port], StoppedWDepth);
  endfunction

  virtual task body();
    bit ok;
    realtime offered_at;
    string counts;
    prepare();
    for (int port = 0; port < env.num_ports; port++) begin
      env.master[port].max_reads  = MAX_READS + 8;
      env.master[port].max_writes = MAX_WRITES + 8;
    end

    for (int round = 0; round < rounds; round++) begin
      wait_stopped("clkstop-traffic", round, ok);
      if (!ok) break;
      quiet_pause("clkstop-traffic", round);
      rt_beats = (round == 0) ? RtBeats : 1;
      rt_reads_offered = (round == 0) ? 12 : 24;

      // Offered with cclk stopped
      offered_at = $realtime;
      ports_started = 0;
      for (int port = 0; port < env.num_ports; port++) begin
        automatic int p = port;
        automatic int r = round;
        automatic int unsigned delay_ns = fy_urand_range(0, 600);
        fork
          begin
            #(delay_ns * 1ns);
            offer(r, p);
          end
        join_none
      end
      wait_running("clkstop-traffic", round, 20us);
      if (running_at == 0) break;
      if (ports_started != env.num_ports) begin
        fy_tb_log::error("clkstop-traffic", $sformatf(
                         "round %0d: only %0d ports offered traffic before cclk ran", round,
                         ports_started));
        wait (ports_started == env.num_ports);
      end
      check_wake("clkstop-traffic", round);
      counts = "";
      for (int port = 0; port < env.num_ports; port++) begin
        check_counts(round, port);
        counts = {
          counts,
          $sformatf(
              " port %0d AW %0d W %0d AR %0d B %0d R %0d;",
              port,
              stop_watch.aw[port],
              stop_watch.w[port],
              stop_watch.ar[port],
              stop_watch.b[port],
              stop_watch.r[port]
          )
        };
      end

      wait_offered();
      foreach (offered[k]) begin
        if (offered[k].write) check_write("clkstop-traffic", offered[k]);
        else check_read("clkstop-traffic", offered[k]);
      end
      check_srx("clkstop-traffic", round);
      figure("clkstop-traffic", $sformatf(
             "round %0d: cclk stopped %0.0f ns before the traffic, wake_o %0.1f ns after the first VALID, cclk ran %0.0f ns after wake_o",
             round, (offered_at - stopped_at) / 1ns,
             (stop_watch.wake_at - stop_watch.first_valid_at) / 1ns,
             (running_at - stop_watch.wake_at) / 1ns));
      figure("clkstop-traffic", $sformatf("round %0d: handshakes with cclk stopped:%s", round, counts
             ));
      read_back(round);
    end
    env.reg_write(RegSrIdleCycles, 32'd0);
  endtask
endclass

// WRITES IN FLIGHT WITH CCLK STOPPED, A PORT RESET AND APB ACCESSES
// As clkstop-traffic, with sixteen two-beat writes on every general port
// (four-beat reads on the real-time port) and a restart delay of 3 us. Once
// every port has taken four addresses, one port per round is reset for 50
// to 300 ns and released with cclk still stopped, and STATUS and a QoS
// register are accessed over APB, during the reset in even rounds and
// before it in odd ones. The outcome the test checks:
//   the reset port takes no transfer from its release until cclk has run,
//     because its controller half can leave reset only with cclk, and its
//     first write and read, offered at the release, then complete,
//   the writes of the reset port without B may be written in part, and
//     while admission stays closed in the four aclk and four cclk cycles
//     after the reset, at most one request per channel reaches DRAM,
//   every other port completes its writes with OKAY, read back correctly,
//   STATUS reads INIT_DONE and SELF_REFRESH at SP0 without PSLVERR, and the
//     QoS register reads back as written,
//   wake_o stays up until cclk runs, and both channels leave self-refresh.
// A last stop is ended by an APB write alone, which must raise wake_o and
// restart cclk.
class fy_test_clkstop_reset extends fy_test_clkstop;
  int unsigned writes_offered = 16;
  int unsigned rt_reads_offered = 8;
  int unsigned apb_while_stopped;
  int unsigned resets_while_stopped;
  int unsigned victim_written[NUM_CHANNELS];  // requests of the reset port that reached DRAM

  function new(fy_tb_env env);
    super.new(env);
    restart_ns = 3000;
    void'($value$plusargs("clk_restart_ns=%d", restart_ns));
    min_checked = 200;
  endfunction

  task apb_access(int round);
    logic [31:0] status;
    logic [31:0] value;
    logic [11:0] offset;
    bit stopped;
    stopped = env.clk_vif.running === 1'b0;
    env.reg_read(REG_STATUS, status);
    stopped = stopped && env.clk_vif.running === 1'b0;
    if (stopped && ((status & StatusSelfRefresh) == 0 || (status & STATUS_INIT_DONE) == 0 ||
                    status[1:0] != 2'd0)) begin
      fy_tb_log::error("clkstop-reset", $sformatf(
                       "round %0d: STATUS %08h with cclk stopped in self-refresh at SP0", round,
                       status));
    end
    offset = REG_PORT_BASE + REG_PORT_STRIDE * 12'(round % 2) + REG_STARVE_BOUND;
    env.reg_write(offset, 32'(200 + round));
    env.reg_read(offset, value);
    if (value[15:0] != 16'(200 + round)) begin
      fy_tb_log::error("clkstop-reset", $sformatf(
                       "round %0d: STARVE_BOUND of port %0d reads %0d after writing %0d", round,
                       round % 2, value[15:0], 200 + round));
    end
    if (stopped && env.clk_vif.running === 1'b0) apb_while_stopped++;
  endtask

  // A configuration write is a wake source of its own. What the block does
  // after the restart is left open, so only the wake, the restart, the
  // register and a later read are checked.
  task apb_alone(int round);
    bit ok;
    logic [31:0] value;
    logic [11:0] offset;
    realtime written_at;
    fy_axi_txn txn;
    wait_stopped("clkstop-reset", round, ok);
    if (!ok) return;
    quiet_pause("clkstop-reset", round);
    offset = REG_PORT_BASE + REG_STARVE_BOUND;
    written_at = $realtime;
    env.reg_write(offset, 32'd256);
    wait_running("clkstop-reset", round, 20us);
    if (running_at == 0) return;
    if (stop_watch.wake_at == 0 || stop_watch.wake_drops > 0) begin
      fy_tb_log::error("clkstop-reset", $sformatf(
                       "APB write with cclk stopped: wake_o rose at %0t and fell %0d times before cclk ran",
                       stop_watch.wake_at, stop_watch.wake_drops));
    end
    env.reg_read(offset, value);
    if (value[15:0] != 16'd256) begin
      fy_tb_log::error("clkstop-reset", $sformatf(
                       "STARVE_BOUND of port 0 reads %0d after writing 256 with cclk stopped",
                       value[15:0]));
    end
    env.read_block(0, ReadBase + 32'h40, txn, 6'h23);
    check_read("clkstop-reset", txn);
    figure("clkstop-reset", $sformatf(
           "APB write alone with cclk stopped: wake_o %0.1f ns after the write began, cclk ran %0.0f ns after wake_o",
           (stop_watch.wake_at - written_at) / 1ns, (running_at - stop_watch.wake_at) / 1ns));
  endtask

  // Requests of the reset port written to DRAM. With admission closed
  // through the four aclk and four cclk cycles after the reset, at most one
  // more per channel may be admitted.
  task check_victim_writes(int round, int victim, fy_axi_txn first_write);
    logic [AXI_ADDR_W-1:0] addr;
    realtime srx_at;
    bit closed;
    int unsigned missing;
    foreach (victim_written[ch]) victim_written[ch] = 0;
    missing = 0;
    foreach (offered[k]) begin
      if (!offered[k].write || offered[k] == first_write) continue;
      for (int beat = 0; beat < offered[k].beats(); beat++) begin
        addr = offered[k].beat_addr(beat);
        if (offered[k].port != victim) missing += (watch.wr_count(addr) == 0);
        else if (watch.wr_count(addr) > 0) victim_written[addr[8]]++;
      end
    end
    if (missing > 0) begin
      fy_tb_log::error("clkstop-reset", $sformatf(
                       "round %0d: %0d requests of the other ports never reached DRAM", round,
                       missing));
    end
    srx_at = env.device[0].srx_time;
    if (env.device[1].srx_time < srx_at) srx_at = env.device[1].srx_time;
    closed = srx_at > running_at + 4.0 * CclkPeriodNs[0] * 1ns;
    foreach (victim_written[ch]) begin
      if (closed && victim_written[ch] > 1) begin
        fy_tb_log::error("clkstop-reset", $sformatf(
                         "round %0d: %0d requests of port %0d reached channel %0d after its reset with admission closed, at most one may",
                         round, victim_written[ch], victim, ch));
      end
    end
    if (!closed) begin
      fy_tb_log::info("clkstop-reset", $sformatf(
                      "round %0d: SRX within four cycles of the restart, written requests of the reset port not bounded",
                      round));
    end
  endtask

  function int unsigned addresses_taken(int port);
    return stop_watch.aw[port] + stop_watch.ar[port];
  endfunction

  virtual task body();
    bit ok;
    int victim;
    time waited;
    realtime released_at;
    int unsigned taken_before;
    fy_axi_txn first_write;
    fy_axi_txn first_read;
    string counts;
    prepare();
    watch = new(env);
    watch.run();

    for (int round = 0; round < env.num_ports; round++) begin
      victim = round;
      wait_stopped("clkstop-reset", round, ok);
      if (!ok) break;
      quiet_pause("clkstop-reset", round);

      // Writes in flight on every port
      for (int port = 0; port < env.num_ports; port++) begin
        if (env.read_only[port]) begin
          for (int k = 0; k < int'(rt_reads_offered); k++) begin
            submit(port, pool_read(port, RtBeats, AXI_ID_W'(k % 4)));
          end
        end else begin
          for (int k = 0; k < int'(writes_offered); k++) begin
            submit(port, page_write(round, port, k, AXI_ID_W'(k % 4)));
            for (int beat = 0; beat < 2; beat++) watch.watch(offered[$].beat_addr(beat));
          end
        end
      end
      waited = 0;
      while (waited < 1us) begin
        ok = 1;
        for (int port = 0; port < env.num_ports; port++) if (addresses_taken(port) < 4) ok = 0;
        if (ok) break;
        #10ns;
        waited += 10ns;
      end
      if (!ok || env.clk_vif.running !== 1'b0) begin
        fy_tb_log::error("clkstop-reset", $sformatf(
                         "round %0d: not every port took four addresses with cclk stopped", round));
      end

      // Port reset and APB accesses
      if (round % 2 == 1) apb_access(round);
      taken_before = stop_watch.handshakes(victim);
      env.axi_vif[victim].aresetn = 1'b0;
      #(fy_urand_range(50, 300) * 1ns);
      if (round % 2 == 0) apb_access(round);
      if (env.clk_vif.running !== 1'b0) begin
        fy_tb_log::error("clkstop-reset", $sformatf(
                         "round %0d: cclk ran before the release of port %0d", round, victim));
      end else begin
        resets_while_stopped++;
      end
      env.axi_vif[victim].aresetn = 1'b1;
      released_at = $realtime;

      // First access at the release
      first_write = null;
      if (!env.read_only[victim]) begin
        first_write = page_write(round, victim, 32, 6'h21);
        submit(victim, first_write, 1);
      end
      first_read = pool_read(victim, 1, 6'h22);
      submit(victim, first_read, 1);

      wait_running("clkstop-reset", round, 20us);
      if (running_at == 0) break;
      check_wake("clkstop-reset", round);
      if (stop_watch.after_release[victim] != 0) begin
        fy_tb_log::error("clkstop-reset", $sformatf(
                         "round %0d: port %0d took %0d transfers after its release at %0t, before cclk ran at %0t",
                         round, victim, stop_watch.after_release[victim], released_at,
                         running_at));
      end
      counts = "";
      for (int port = 0; port < env.num_ports; port++) begin
        if (port != victim) check_no_response("clkstop-reset", round, port);
        counts = {
          counts,
          $sformatf(
              " port %0d AW %0d W %0d AR %0d;",
              port,
              stop_watch.aw[port],
              stop_watch.w[port],
              stop_watch.ar[port]
          )
        };
      end

      wait_offered();
      foreach (offered[k]) begin
        if (offered[k].write) check_write("clkstop-reset", offered[k]);
        else check_read("clkstop-reset", offered[k]);
      end
      if ((first_write != null && (first_write.aborted || first_write.t_addr < running_at)) ||
          first_read.aborted || first_read.t_addr < running_at) begin
        fy_tb_log::error("clkstop-reset", $sformatf(
                         "round %0d: first access of port %0d not served after the restart",
                         round, victim));
      end
      check_srx("clkstop-reset", round);
      figure("clkstop-reset", $sformatf(
             "round %0d: port %0d reset after %0d of its handshakes with cclk stopped, released %0.0f ns before cclk ran, transfers after the release %0d, APB %s the reset",
             round, victim, taken_before, (running_at - released_at) / 1ns,
             stop_watch.after_release[victim], round % 2 == 0 ? "during" : "before"));
      figure("clkstop-reset", $sformatf("round %0d: handshakes with cclk stopped:%s", round, counts));
      read_back(round);
      check_victim_writes(round, victim, first_write);
      figure("clkstop-reset", $sformatf(
             "round %0d: requests of port %0d written after its reset: %0d on channel 0, %0d on channel 1",
             round, victim, victim_written[0], victim_written[1]));
    end
    apb_alone(env.num_ports);
    env.reg_write(RegSrIdleCycles, 32'd0);

    figure("clkstop-reset", $sformatf(
           "%0d port resets released and %0d APB sequences done with cclk stopped, in %0d rounds",
           resets_while_stopped, apb_while_stopped, env.num_ports));
    if (resets_while_stopped != env.num_ports || apb_while_stopped != env.num_ports) begin
      fy_tb_log::error("clkstop-reset", "not every round had its reset and APB access with cclk stopped");
    end
  endtask
endclass

// REQUESTS AND REFRESH RACING POWER-DOWN
// PD_IDLE is 4 cycles, so every pause of the traffic ends in PDE. Port 0
// offers a single-beat access after a pause that is swept in aclk cycles
// across the idle count, PDE and PDX, and port 1 follows it after 0 to 7
// cycles, so it lands in PDX or tXP of the exit port 0 caused. Every tenth
// pause is long enough for a refresh to fall due in power-down. The device
// models check every timing rule. The test counts PDX in the first cycle
// tCKE allows after PDE, first commands in the first cycle tXP allows, and
// exits for refresh and for requests, and fails when one stays at zero.
class fy_test_pd_race extends fy_test_rt;
  int pairs = 160;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 60;
  endfunction

  task one_access(int port, logic [AXI_ADDR_W-1:0] addr, bit write, output fy_axi_txn txn);
    if (write) begin
      env.write_block(env.writer(port), addr, fy_random_data(), 6'h15, 0);
      txn = env.last_txn;
    end else begin
      env.read_block(port, addr, txn, 6'h16, 0);
      txn.user = AXI_USER_W'(env.read_only[port] ? rt_deadline : 0);
    end
  endtask

  virtual task body();
    logic [AXI_ADDR_W-1:0] blocks[$];
    fy_axi_txn first_txn;
    fy_axi_txn second_txn;
    int second_port;
    int unsigned totals[6];
    env.bringup();
    start_monitor();
    ensure_sp0();
    watch = new(env);
    watch.run();
    if (is_p3rt()) program_display();
    for (int k = 0; k < 32; k++) begin
      blocks.push_back({16'(16'h0360 + k % 3), 2'(k), 5'(k >> 2), 1'(k % 2), 2'(k >> 1), 1'b0,
                        5'h0});
      env.write_block(k % 2, blocks[k], fy_random_data(), 6'h14);
    end
    env.reg_write(RegPdIdleCycles, 32'd4);
    watch.pd_idle = 4;

    for (int k = 0; k < pairs; k++) begin
      if (k % 10 == 9) #(fy_urand_range(1500, 3000) * 1ns);
      else repeat (k % 40) @(negedge env.axi_vif[0].aclk);
      one_access(0, blocks[$urandom%blocks.size()], $urandom % 3 == 0, first_txn);
      repeat (k % 8) @(negedge env.axi_vif[0].aclk);
      second_port = (k % 3 == 2) ? env.num_ports - 1 : 1;
      one_access(second_port, blocks[$urandom%blocks.size()],
                 $urandom % 3 == 0 && !env.read_only[second_port], second_txn);
      env.master[first_txn.port].wait_done(first_txn);
      env.master[second_txn.port].wait_done(second_txn);
    end
    env.reg_write(RegPdIdleCycles, 32'd0);
    watch.pd_idle = 0;

    foreach (totals[k]) totals[k] = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      totals[0] += watch.n_pde[ch];
      totals[1] += watch.n_pdx[ch];
      totals[2] += watch.pdx_at_tcke[ch];
      totals[3] += watch.first_at_txp[ch];
      totals[4] += watch.refresh_after_pdx[ch];
      totals[5] += watch.request_after_pdx[ch];
      figure("pd-race", $sformatf(
             "channel %0d: PDE %0d, PDX %0d, PDX at tCKE %0d, first command at tXP %0d, exits for refresh %0d, for requests %0d, shortest power-down %0d cycles",
             ch, watch.n_pde[ch], watch.n_pdx[ch], watch.pdx_at_tcke[ch], watch.first_at_txp[ch],
             watch.refresh_after_pdx[ch], watch.request_after_pdx[ch], watch.shortest_pd[ch]));
    end
    if (totals[0] == 0) fy_tb_log::error("pd-race", "no power-down entry");
    if (totals[2] == 0) fy_tb_log::error("pd-race", "no PDX in the first cycle after tCKE");
    if (totals[3] == 0) fy_tb_log::error("pd-race", "no command in the first cycle after tXP");
    if (totals[4] == 0) fy_tb_log::error("pd-race", "no power-down exit for a refresh");
    if (totals[5] == 0) fy_tb_log::error("pd-race", "no power-down exit for a request");
  endtask
endclass

// P3RT AND POWER-STATE TEST SELECTION
function automatic fy_test fy_make_p3rt_test(string name, fy_tb_env env);
  fy_test_rt_latency rt_latency;
  fy_test_rt_budget rt_budget;
  fy_test_rt_behind_write rt_behind_write;
  fy_test_rt_inherit rt_inherit;
  fy_test_rt_watermark rt_watermark;
  fy_test_ctrl_reset_writes ctrl_reset_writes;
  fy_test_clkstop_traffic clkstop_traffic;
  fy_test_clkstop_reset clkstop_reset;
  fy_test_pd_race pd_race;
  case (name)
    "rt-latency", "rt-latency-at-reset", "rt-latency-one-bank": begin
      rt_latency = new(env);
      rt_latency.name = name;
      if (name != "rt-latency") rt_latency.use_reset_settings();
      rt_latency.one_bank = (name == "rt-latency-one-bank");
      return rt_latency;
    end
    "rt-budget", "rt-budget-at-reset": begin
      rt_budget = new(env);
      rt_budget.name = name;
      if (name == "rt-budget-at-reset") rt_budget.use_reset_settings();
      return rt_budget;
    end
    "rt-behind-write": begin
      rt_behind_write = new(env);
      return rt_behind_write;
    end
    "rt-inherit": begin
      rt_inherit = new(env);
      return rt_inherit;
    end
    "rt-watermark": begin
      rt_watermark = new(env);
      return rt_watermark;
    end
    "ctrl-reset-writes": begin
      ctrl_reset_writes = new(env);
      return ctrl_reset_writes;
    end
    "clkstop-traffic": begin
      clkstop_traffic = new(env);
      return clkstop_traffic;
    end
    "clkstop-reset": begin
      clkstop_reset = new(env);
      return clkstop_reset;
    end
    "pd-race": begin
      pd_race = new(env);
      return pd_race;
    end
    "stress", "stress-refresh-credit", "stress-watermark": return fy_make_stress_test(name, env);
    default: return fy_make_share_test(name, env);
  endcase
endfunction
