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

// Frame of the P3RT and power-state tests. Port 2 of P3RT is the real-time
// port. It is programmed as a display controller would program it:
//   ARUSER 6, a deadline 96 cycles after admission, with URGENCY.THRESH 8,
//     so every real-time read is urgent from its admission,
//   URGENCY.QUEUE_WAIT at its reset value of 1024,
//   RT_LIMIT 32 beats, two reads of 16 beats accepted at a time,
//   PAGE.RT_RESERVE 8 queue entries,
//   QoS of every port at its reset values.
class fy_test_rt extends fy_test_perf;
  localparam int RtPort = 2;
  localparam real LatencyLimit = 300.0;  // controller cycles at SP0
  localparam logic [11:0] RegPdIdleCycles = 12'h02C;
  localparam logic [11:0] RegSrIdleCycles = 12'h030;
  localparam logic [11:0] RegRtPrefetch = 12'h034;
  localparam logic [11:0] RegRtLimit = 12'h03C;
  localparam logic [31:0] StatusWmTimeout = 32'h80;

  // DISPLAY PORT SETTINGS
  int unsigned rt_deadline = 6;
  int unsigned urgency_thresh = 8;
  int unsigned rt_limit = 32;
  int unsigned rt_reserve = 8;

  fy_rt_watch watch;
  fy_axi_txn rt_reads[$];
  logic [AXI_ADDR_W-1:0] pool[$];  // pages of the general ports
  logic [AXI_ADDR_W-1:0] rt_pages[$];  // pages the real-time port reads
  int unsigned read_pct[MAX_PORTS];  // of the general streams

  // +rt_thresh overrides URGENCY.THRESH, to see a test fail without urgency.
  function new(fy_tb_env env);
    super.new(env);
    void'($value$plusargs("rt_thresh=%d", urgency_thresh));
  endfunction

  function bit is_p3rt();
    return env.num_ports == 3 && env.read_only[RtPort];
  endfunction

  task program_display();
    env.reg_write(REG_URGENCY, {16'd1024, 8'h0, 8'(urgency_thresh)});
    env.reg_write(REG_PAGE, {18'h0, 6'(rt_reserve), 8'h0});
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
    for (int bank = 0; bank < 4; bank++) begin
      for (int column = 0; column < 4; column++) begin
        rt_pages.push_back({16'h0300, 2'(bank), 2'(column), 12'h000});
      end
    end
    env.bringup();
    start_monitor();
    ensure_sp0();
    watch = new(env);
    watch.run();
    if (is_p3rt()) program_display();
    fill_pages(rt_pages);
  endtask

  // Writes whole pages through the general ports and waits for their B, so
  // it can run beside streams, unlike env.fill.
  task fill_pages(logic [AXI_ADDR_W-1:0] pages[$]);
    fy_axi_txn txns[$];
    fy_axi_txn txn;
    foreach (pages[k]) begin
      for (int offset = 0; offset < 4096; offset += 512) begin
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

  function real latency_cycles(fy_axi_txn txn);
    return real'(txn.t_done - txn.t_addr) / (CclkPeriodNs[0] * 1000.0);
  endfunction

  function fy_axi_txn rt_read(logic [AXI_ADDR_W-1:0] page, int beats, logic [AXI_ID_W-1:0] id);
    fy_axi_txn txn;
    txn = new();
    txn.write = 0;
    txn.id = id;
    txn.len = AXI_LEN_W'(beats - 1);
    txn.user = AXI_USER_W'(rt_deadline);
    txn.addr = page + 32'(fy_urand_range(0, 128 - beats) * 32);
    return txn;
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
            txn = rt_read(rt_pages[$urandom%rt_pages.size()], fy_urand_range(min_beats, max_beats),
                          AXI_ID_W'(serial % 4));
            env.master[RtPort].submit(txn);
            rt_reads.push_back(txn);
            serial++;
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
  // completed reads, and an error for every read above the limit.
  function void report_latency(string name, fy_axi_txn reads[$]);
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
      if (cycles > LatencyLimit && reads[k].beats() <= 16) begin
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
endclass

// REAL-TIME LATENCY UNDER LOAD
// Both general ports keep 48 random bursts of up to 16 beats offered or
// outstanding over the general pool, one write in three for the first half
// of the window and two writes in three for the second. The real-time
// port reads 1 to 16 beats at random points of its pages, at most two
// reads outstanding. Refresh is on and no switch runs.
class fy_test_rt_latency extends fy_test_rt;
  longint warmup = 3000;
  longint window = 30000;
  int unsigned general_depth = 48;

  // Samples in which both general ports had at least eight bursts offered
  // or outstanding
  int unsigned samples;
  int unsigned busy_samples;
  bit sampling;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 1000;
    void'($value$plusargs("rt_window=%d", window));
  endfunction

  task sample_load();
    fork
      while (sampling) begin
        samples++;
        if (env.master[0].pending() >= 8 && env.master[1].pending() >= 8) busy_samples++;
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
    fy_axi_txn measured[$];
    real share_sum;
    int share_windows;
    time from_time;
    setup();
    saturate_ports();
    for (int port = 0; port < 2; port++) general_stream(port, general_depth, 67);
    rt_stream(2, 1, 16, 300);
    wait_cycles(warmup);

    first = rt_reads.size();
    from_cycle = mon.cycle();
    from_time = $time;
    foreach (refreshes[ch]) refreshes[ch] = env.device[ch].n_ref;
    sre_before = env.device[0].n_sre + env.device[1].n_sre;
    samples = 0;
    busy_samples = 0;
    sampling = 1;
    sample_load();
    wait_cycles(window / 2);
    read_pct[0] = 33;
    read_pct[1] = 33;
    wait_cycles(window - window / 2);
    sampling = 0;
    to_cycle = mon.cycle();
    last = rt_reads.size();
    foreach (refreshes[ch]) refreshes[ch] = env.device[ch].n_ref - refreshes[ch];
    end_streams();

    for (int k = first; k < last; k++) measured.push_back(rt_reads[k]);
    report_latency("rt-latency", measured);

    // Background reached, refresh ran, no switch
    share_sum = 0;
    share_windows = 0;
    for (longint unsigned w = longint'(from_time / env.model.share_window) + 1;
         w < longint'($time / env.model.share_window); w++) begin
      share_sum += env.model.window_share(RtPort, w);
      share_windows++;
    end
    figure("rt-latency", $sformatf(
           "background: utilization channel 0 %0.3f, channel 1 %0.3f, both general ports loaded in %0d of %0d samples, refreshes %0d and %0d, real-time share of the bytes %0.3f over %0d windows of %0t",
           env.device[0].utilization(from_cycle, to_cycle), env.device[1].utilization(from_cycle,
           to_cycle), busy_samples, samples, refreshes[0], refreshes[1],
           share_windows > 0 ? share_sum / share_windows : 0.0, share_windows,
           env.model.share_window));
    if (measured.size() < 100) begin
      fy_tb_log::error("rt-latency", $sformatf(
                       "only %0d real-time reads measured", measured.size()));
    end
    if (real'(busy_samples) < 0.9 * real'(samples)) begin
      fy_tb_log::error("rt-latency", "general ports not saturated through the window");
    end
    foreach (refreshes[ch]) begin
      if (refreshes[ch] == 0) begin
        fy_tb_log::error("rt-latency", $sformatf("no refresh on channel %0d", ch));
      end
    end
    if (env.device[0].n_sre + env.device[1].n_sre != sre_before) begin
      fy_tb_log::error("rt-latency", "self-refresh entered in the window");
    end
  endtask
endclass

// REAL-TIME LATENCY AGAINST BEAT COUNT
// The load of rt-latency, with single real-time reads of each length from 1
// to 16 beats in random order, then reads of 32 and 64 beats, which are
// outside the limit and only checked for data.
class fy_test_rt_budget extends fy_test_rt;
  int reps = 6;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 1000;
  endfunction

  virtual task body();
    int order[$];
    fy_axi_txn by_beats[int][$];
    fy_axi_txn all_reads[$];
    fy_axi_txn txn;
    setup();
    saturate_ports();
    for (int port = 0; port < 2; port++) general_stream(port, 48, 67);
    wait_cycles(3000);

    for (int rep = 0; rep < reps; rep++) begin
      for (int beats = 1; beats <= 16; beats++) order.push_back(beats);
    end
    order.shuffle();
    order.push_back(32);
    order.push_back(64);
    order.push_back(32);
    order.push_back(64);
    foreach (order[k]) begin
      txn = rt_read(rt_pages[$urandom%rt_pages.size()], order[k], 6'h1);
      env.master[RtPort].submit(txn);
      env.master[RtPort].wait_done(txn);
      by_beats[order[k]].push_back(txn);
      if (order[k] <= 16) all_reads.push_back(txn);
      #(fy_urand_range(50, 400) * 1ns);
    end
    end_streams();

    // 117 cycles plus one per beat after the first is the planned budget,
    // printed for comparison. The limit is 300 cycles.
    foreach (by_beats[beats]) begin
      real worst;
      real sum;
      string note;
      note = "limit 300";
      if (beats > 16) note = "outside the limit, data only";
      worst = 0;
      sum = 0;
      foreach (by_beats[beats][k]) begin
        real cycles;
        cycles = latency_cycles(by_beats[beats][k]);
        sum += cycles;
        if (cycles > worst) worst = cycles;
      end
      figure("rt-budget", $sformatf(
             "%0d beats: worst %0.1f, mean %0.1f cycles over %0d reads (budget %0d, %s)", beats,
             worst, sum / by_beats[beats].size(), by_beats[beats].size(), 117 + beats - 1, note));
    end
    report_latency("rt-budget", all_reads);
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

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 100;
  endfunction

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

    // Busy, level reaches the watermark
    env.rt_level = 8'h20;
    rt_stream(2, 1, 8, 0);
    wait_cycles(500);
    write_switch(1, cmd);
    wait_cycles(hold);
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
    rt_stream(2, 1, 8, 0);
    wait_cycles(500);
    env.axi_vif[RtPort].aresetn = 1'b0;
    no_wait_case("port in reset", 1);
    #200ns;
    env.axi_vif[RtPort].aresetn = 1'b1;
    wait_cycles(500);

    // Busy, level held low
    write_switch(0, cmd);
    wait_switch_done(0, 200us);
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

// PORT TRAFFIC WHILE CCLK IS STOPPED IN SELF-REFRESH
// SR_IDLE is 1500 cycles. Once both channels are in self-refresh and the
// clock generator has stopped cclk, every port is offered a read of a block
// written before, and every general port a write. wake_o must rise, cclk
// must run again, both channels must leave self-refresh, and the reads and
// writes must complete with the right data.
class fy_test_clkstop_traffic extends fy_test_rt;
  int rounds = 2;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 8;
  endfunction

  virtual task body();
    logic [AXI_ADDR_W-1:0] known[MAX_PORTS];
    logic [AXI_DATA_W-1:0] known_data[MAX_PORTS];
    fy_axi_txn reads[MAX_PORTS];
    fy_axi_txn writes[MAX_PORTS];
    fy_axi_txn txn;
    int unsigned srx_before[NUM_CHANNELS];
    int unsigned taken_stopped;
    realtime stopped_at;
    realtime offered_at;
    realtime wake_at;
    realtime running_at;
    time waited;
    env.bringup();
    start_monitor();
    ensure_sp0();
    if (is_p3rt()) program_display();
    for (int port = 0; port < env.num_ports; port++) begin
      known[port] = {16'h0340, 2'(port), 5'(port), 1'(port % 2), 2'(port), 1'b0, 5'h0};
      known_data[port] = fy_random_data();
      env.write_block(env.writer(port), known[port], known_data[port], 6'h10);
    end
    env.reg_write(RegSrIdleCycles, 32'd1500);

    for (int round = 0; round < rounds; round++) begin
      waited = 0;
      while (!(env.device[0].self_refresh && env.device[1].self_refresh &&
               env.clk_vif.running === 1'b0) && waited < 100us) begin
        #50ns;
        waited += 50ns;
      end
      if (env.clk_vif.running !== 1'b0) begin
        fy_tb_log::error("clkstop-traffic", $sformatf(
                         "round %0d: cclk not stopped within 100 us (self-refresh %0b %0b)", round,
                         env.device[0].self_refresh, env.device[1].self_refresh));
        break;
      end
      stopped_at = $realtime;
      foreach (srx_before[ch]) srx_before[ch] = env.device[ch].n_srx;
      #(fy_urand_range(100, 900) * 1ns);

      // Offered with cclk stopped
      offered_at = $realtime;
      for (int port = 0; port < env.num_ports; port++) begin
        reads[port] = new();
        reads[port].write = 0;
        reads[port].id = 6'h11;
        reads[port].addr = known[(port + 1) % env.num_ports];
        reads[port].len = 0;
        reads[port].user = AXI_USER_W'(env.read_only[port] ? rt_deadline : 0);
        env.master[port].submit(reads[port]);
        writes[port] = null;
        if (!env.read_only[port]) begin
          env.write_block(port, {16'(16'h0350 + round), 2'(port), 5'(port), 1'(port % 2), 2'(port),
                                 1'b0, 5'h0}, fy_random_data(), 6'h12, 0);
          writes[port] = env.last_txn;
        end
      end
      wait_signal_high(1, 10us, wake_at);
      wait_signal_high(0, 10us, running_at);
      if (wake_at == 0) begin
        fy_tb_log::error("clkstop-traffic", $sformatf("round %0d: wake_o did not rise", round));
      end
      if (env.clk_vif.running !== 1'b1) begin
        fy_tb_log::error("clkstop-traffic", $sformatf("round %0d: cclk did not restart", round));
        break;
      end

      for (int port = 0; port < env.num_ports; port++) begin
        env.master[port].wait_done(reads[port]);
        if (writes[port] != null) env.master[port].wait_done(writes[port]);
      end
      taken_stopped = 0;
      for (int port = 0; port < env.num_ports; port++) begin
        if (reads[port].t_addr < running_at) taken_stopped++;
        if (writes[port] != null && writes[port].t_addr < running_at) taken_stopped++;
        if (reads[port].rresp[0] != RESP_OKAY ||
            reads[port].rdata[0] !== known_data[(port + 1) % env.num_ports]) begin
          fy_tb_log::error("clkstop-traffic", $sformatf(
                           "round %0d: read of port %0d: RRESP %0d, data %s", round, port,
                           reads[port].rresp[0],
                           reads[port].rdata[0] === known_data[(port + 1) % env.num_ports] ?
                           "as written" : "differs"));
        end
        if (writes[port] != null && writes[port].bresp != RESP_OKAY) begin
          fy_tb_log::error("clkstop-traffic", $sformatf(
                           "round %0d: write of port %0d: BRESP %0d", round, port, writes[port].bresp
                           ));
        end
      end
      foreach (srx_before[ch]) begin
        if (env.device[ch].n_srx == srx_before[ch]) begin
          fy_tb_log::error("clkstop-traffic", $sformatf(
                           "round %0d: channel %0d served traffic without SRX", round, ch));
        end
      end
      figure("clkstop-traffic", $sformatf(
             "round %0d: cclk stopped %0.0f ns before the traffic, wake_o %0.0f ns and cclk %0.0f ns after it, %0d address handshakes before cclk ran",
             round, (offered_at - stopped_at) / 1ns, (wake_at - offered_at) / 1ns,
             (running_at - offered_at) / 1ns, taken_stopped));

      // Written blocks read back by another port
      for (int port = 0; port < env.num_ports; port++) begin
        if (writes[port] == null) continue;
        env.read_block((port + 1) % 2, writes[port].addr, txn, 6'h13);
        if (txn.rdata[0] !== writes[port].wdata[0]) begin
          fy_tb_log::error("clkstop-traffic", $sformatf(
                           "round %0d: write of port %0d reads back wrong", round, port));
        end
      end
    end
    env.reg_write(RegSrIdleCycles, 32'd0);
  endtask

  // Waits for wake_o (which 1) or the clock running (which 0) and returns
  // the time it was seen.
  task wait_signal_high(bit which, time limit, output realtime seen_at);
    time waited;
    waited = 0;
    seen_at = 0;
    while (waited < limit) begin
      if ((which && env.clk_vif.wake === 1'b1) || (!which && env.clk_vif.running === 1'b1)) begin
        seen_at = $realtime;
        return;
      end
      #1ns;
      waited += 1ns;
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
  fy_test_rt_watermark rt_watermark;
  fy_test_ctrl_reset_writes ctrl_reset_writes;
  fy_test_clkstop_traffic clkstop_traffic;
  fy_test_pd_race pd_race;
  case (name)
    "rt-latency": begin
      rt_latency = new(env);
      return rt_latency;
    end
    "rt-budget": begin
      rt_budget = new(env);
      return rt_budget;
    end
    "rt-behind-write": begin
      rt_behind_write = new(env);
      return rt_behind_write;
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
    "pd-race": begin
      pd_race = new(env);
      return pd_race;
    end
    default: return null;
  endcase
endfunction
