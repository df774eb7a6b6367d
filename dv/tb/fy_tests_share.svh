// COLUMN COMMANDS PER PORT
// Each port of the share tests reads and writes rows of its own, so every
// column command on such a row is one admitted request of the port that owns
// it.
class fy_share_watch;
  fy_tb_env env;
  int unsigned row_base[MAX_PORTS];
  int unsigned row_count = 16;
  longint columns[MAX_PORTS][NUM_CHANNELS][$];  // cycle of each column command

  function new(fy_tb_env env);
    this.env = env;
    foreach (row_base[port]) row_base[port] = 16'h0400 + 16'h0100 * port;
  endfunction

  function logic [AXI_ADDR_W-1:0] row_addr(int port, int unsigned row = 0);
    return {16'(row_base[port] + row), 16'h0};
  endfunction

  function int owner(logic [ROW_W-1:0] row);
    foreach (row_base[port]) begin
      if (int'(row) >= int'(row_base[port]) && int'(row) < int'(row_base[port] + row_count)) begin
        return port;
      end
    end
    return -1;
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

  function void on_edge(int ch);
    fy_device dev;
    int port;
    dev = env.device[ch];
    if (dev.last_rd == dev.cycle && dev.rd_pipe.size() > 0) begin
      port = owner(dev.rd_pipe[$].addr.row);
      if (port >= 0) columns[port][ch].push_back(dev.cycle);
    end
    if (dev.last_wr == dev.cycle) begin
      port = owner(dev.wr_addr.row);
      if (port >= 0) columns[port][ch].push_back(dev.cycle);
    end
  endfunction

  // Column commands of port on channel ch (both channels for -1) in cycles
  // from_cycle to to_cycle - 1.
  function int unsigned count(int port, int ch, longint from_cycle, longint to_cycle);
    int unsigned n;
    n = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (ch >= 0 && c != ch) continue;
      foreach (columns[port][c][k]) begin
        if (columns[port][c][k] >= from_cycle && columns[port][c][k] < to_cycle) n++;
      end
    end
    return n;
  endfunction
endclass

// Frame of the share and isolation tests of P3RT. The real-time port is
// programmed as in the other real-time tests (ARUSER 6 with URGENCY.THRESH 8,
// PAGE.RT_RESERVE 16, its least value), with QOS_RATE 0x0080, QOS_BURST 64
// and STARVE_BOUND 256. Its master keeps more reads offered than RT_LIMIT
// lets in, so the port is held by the limit and runs over budget. Its reads
// are then held to the starvation limit, and the 300-cycle figure is only
// reported.
// General ports saturate with no pause and take every response.
class fy_test_share_frame extends fy_test_rt;
  localparam longint Window = 10000;  // cycles at SP0
  localparam real FloorFraction = 0.95;
  localparam logic [15:0] RtShareRate = 16'h0080;
  localparam logic [15:0] RtShareBurst = 16'd64;
  localparam int unsigned RtStarveBound = 256;

  fy_share_watch share_watch;
  fy_axi_txn phase_reads[$];  // real-time reads of the running phase
  int unsigned rt_max_beats;
  bit rt_channel0;  // real-time reads kept on channel 0

  // OFFERED LOAD
  bit sampling;
  int unsigned samples;
  int unsigned loaded[MAX_PORTS];

  function new(fy_tb_env env);
    super.new(env);
  endfunction

  task setup_share();
    env.bringup();
    start_monitor();
    ensure_sp0();
    if (!is_p3rt()) fy_tb_log::error(env.test_name, "the share tests need the P3RT bench");
    program_display();
    program_rt_qos(RtShareRate, RtShareBurst, 16'(RtStarveBound));
    env.model.share_window = Window * 3125ps;
    share_watch = new(env);
    share_watch.run();
    for (int port = 0; port < env.num_ports; port++) env.fill(share_watch.row_addr(port), 65536);
    saturate_ports();
  endtask

  task set_rt_limit(int unsigned beats);
    rt_limit = beats;
    env.reg_write(RegRtLimit, 32'(beats));

    // The port takes the new limit through a clock crossing
    #1us;
  endtask

  task program_qos(int port, logic [15:0] rate, logic [7:0] weight, logic [15:0] starve_bound);
    set_port_reg(port, REG_QOS_RATE, {16'h0, rate});
    set_port_reg(port, REG_QOS_WEIGHT, {18'h0, 6'd16, weight});
    set_port_reg(port, REG_STARVE_BOUND, {16'h0, starve_bound});
  endtask

  // STREAMS
  // Sequential bursts of beats through the port's own 64 KB row, one burst
  // every 512 bytes, so 8-beat bursts stay on channel 0 and 16-beat bursts
  // cover both channels.
  task port_stream(int port, int unsigned offset, int beats, int depth, int unsigned write_pct);
    fork
      begin
        int unsigned serial;
        serial = 0;
        streams_running++;
        while (!stop_streams) begin
          while (env.master[port].pending() < depth && !stop_streams) begin
            fy_axi_txn txn;
            txn = new();
            txn.write = ($urandom % 100 < write_pct);
            txn.id = AXI_ID_W'(serial % 16);
            txn.addr = share_watch.row_addr(port) + offset;
            txn.len = AXI_LEN_W'(beats - 1);
            if (txn.write) txn.fill_payload(0);
            env.master[port].submit(txn);
            offset = (offset + 512) % 65536;
            serial++;
          end
          @(negedge env.axi_vif[port].aclk);
        end
        streams_running--;
      end
    join_none
  endtask

  // Real-time reads of 1 to max_beats at random places of the port's row.
  // On channel 0 a read stays inside one 256-byte half of a 512-byte block.
  function fy_axi_txn share_rt_read(int beats, logic [AXI_ID_W-1:0] id);
    fy_axi_txn txn;
    logic [AXI_ADDR_W-1:0] addr;
    txn = new();
    txn.write = 0;
    txn.id = id;
    txn.len = AXI_LEN_W'(beats - 1);
    txn.user = AXI_USER_W'(rt_deadline);
    addr = share_watch.row_addr(RtPort) + 32'($urandom % 65536);
    if (rt_channel0) begin
      addr[8]   = 1'b0;
      addr[7:0] = 8'(fy_urand_range(0, 8 - beats) * 32);
    end else begin
      addr[11:0] = 12'(fy_urand_range(0, 128 - beats) * 32);
    end
    txn.addr = addr;
    return txn;
  endfunction

  // Keeps depth reads offered or outstanding, so an AR always waits at the
  // port. Every long_pct in a hundred is long_beats long.
  task rt_saturate(int depth, int unsigned long_pct = 0, int long_beats = 0);
    fork
      begin
        int unsigned serial;
        serial = 0;
        streams_running++;
        while (!stop_streams) begin
          while (env.master[RtPort].pending() < depth && !stop_streams) begin
            fy_axi_txn txn;
            if ($urandom % 100 < long_pct) txn = share_rt_read(long_beats, AXI_ID_W'(serial % 4));
            else txn = share_rt_read(fy_urand_range(1, rt_max_beats), AXI_ID_W'(serial % 4));
            env.master[RtPort].submit(txn);
            phase_reads.push_back(txn);
            serial++;
          end
          @(negedge env.axi_vif[RtPort].aclk);
        end
        streams_running--;
      end
    join_none
  endtask

  // A general port counts as loaded with eight or more bursts offered or
  // outstanding, the real-time port with an AR waiting at the port.
  task sample_load();
    samples = 0;
    foreach (loaded[port]) loaded[port] = 0;
    sampling = 1;
    fork
      while (sampling) begin
        samples++;
        for (int port = 0; port < env.num_ports; port++) begin
          if (port == RtPort) begin
            if (env.master[port].ar_queue.size() > 0 || env.master[port].ar_current != null) begin
              loaded[port]++;
            end
          end else if (env.master[port].pending() >= 8) begin
            loaded[port]++;
          end
        end
        #200ns;
      end
    join_none
  endtask

  function void check_loaded(string name);
    for (int port = 0; port < env.num_ports; port++) begin
      if (real'(loaded[port]) < 0.9 * real'(samples)) begin
        fy_tb_log::error(name, $sformatf(
                         "port %0d loaded in only %0d of %0d samples", port, loaded[port], samples
                         ));
      end
    end
  endfunction

  // RT_LIMIT
  // Replays the reads of the real-time port in handshake order and checks
  // every AR against the beats accepted and not yet returned at its edge. An
  // R beat handshaken at the same edge counts as returned. The replay also
  // finds the peak and the reads longer than the limit.
  function void check_rt_limit(string name, fy_axi_txn reads[$], int unsigned limit,
                               output int unsigned peak, output int unsigned long_reads);
    longint events[$];
    longint key;
    int unsigned outstanding;
    int unsigned beats;
    int unsigned errors;
    foreach (reads[k]) begin
      if (!reads[k].addr_done) continue;

      // Returns ahead of accepts at the same edge
      events.push_back(
          (longint'(reads[k].t_addr) << 10) | (longint'(1) << 9) | longint'(reads[k].beats()));
      foreach (reads[k].t_beat[b]) events.push_back(longint'(reads[k].t_beat[b]) << 10);
    end
    events.sort();
    outstanding = 0;
    peak = 0;
    long_reads = 0;
    errors = 0;
    foreach (events[k]) begin
      key = events[k];
      if (key[9] == 1'b0) begin
        if (outstanding == 0) begin
          fy_tb_log::error(name, $sformatf("R beat at %0t with no beat outstanding", key >> 10));
        end else begin
          outstanding--;
        end
        continue;
      end
      beats = int'(key[8:0]);
      if (beats > limit) long_reads++;
      if (outstanding > 0 && outstanding + beats > limit) begin
        errors++;
        if (errors <= 10) begin
          fy_tb_log::error(name, $sformatf(
                           "AR of %0d beats accepted at %0t with %0d beats outstanding, RT_LIMIT %0d",
                           beats,
                           key >> 10,
                           outstanding,
                           limit
                           ));
        end
      end
      outstanding += beats;
      if (beats <= limit && outstanding > peak) peak = outstanding;
    end
    if (errors > 0) begin
      fy_tb_log::error(name, $sformatf("%0d ARs accepted beyond RT_LIMIT %0d", errors, limit));
    end
  endfunction

  function real per_cycle(int port, int ch, longint from_cycle, longint to_cycle);
    return real'(share_watch.count(port, ch, from_cycle, to_cycle)) / real'(to_cycle - from_cycle);
  endfunction

  // Bytes of every port per share window of the model inside the interval.
  function string window_bytes(time from_time, time to_time);
    string text;
    longint unsigned total;
    text = "";
    for (
        longint unsigned w = longint'(from_time / env.model.share_window) + 1;
        w < longint'(to_time / env.model.share_window);
        w++
    ) begin
      total = 0;
      for (int port = 0; port < env.num_ports; port++) total += env.model.window_bytes(port, w);
      text = {text, " ["};
      for (int port = 0; port < env.num_ports; port++) begin
        text = {
          text,
          $sformatf(
              "%s%0.3f",
              port == 0 ? "" : " ",
              total == 0 ? 0.0 : real'(env.model.window_bytes(
                  port, w
              )) / real'(total)
          )
        };
      end
      text = {text, "]"};
    end
    return text;
  endfunction
endclass

// ISOLATION OF A GENERAL PORT ON P3RT
// Every port works on channel 0 only, in 256-byte bursts, as in the
// isolation test of P4. Run twice, with port 0 and then port 1 as the victim:
//   victim: reads, QOS_RATE 0x0040 (0.25 request per cycle, 25% of the
//     channel), weight 1, STARVE_BOUND 256,
//   aggressor (the other general port): one write in three, QOS_RATE 0x0010
//     (1/16), weight 8, STARVE_BOUND 65535, so it stays over budget,
//   real-time port: reads of 1 to 8 beats, RT_LIMIT 32, QOS_RATE 0x0080.
// The victim must be admitted at least 95% of its share in every
// 10,000-cycle window, counted as column commands on its rows. Every
// real-time read must meet the starvation limit and every AR RT_LIMIT.
// rt-isolation-limit8 runs the same with RT_LIMIT 8, and +iso_rt_limit
// overrides RT_LIMIT in both. rt-isolation-reverse and +iso_reverse take port
// 1 as the victim first, so a shortfall can be told from the phase order.
class fy_test_rt_isolation extends fy_test_share_frame;
  longint warmup = 5000;
  int windows = 2;
  int unsigned rt_limit_setting = 32;
  int victim_order[$] = '{0, 1};
  logic [15:0] victim_rate = 16'h0040;
  logic [15:0] aggressor_rate = 16'h0010;

  function new(fy_tb_env env);
    super.new(env);
    min_checked  = 5000;
    rt_max_beats = 8;
    rt_channel0  = 1;
    void'($value$plusargs("iso_rt_limit=%d", rt_limit_setting));
    if ($test$plusargs("iso_reverse")) victim_order = '{1, 0};
  endfunction

  task one_victim(int victim);
    int aggressor;
    longint from_cycle;
    longint to_cycle;
    time from_time;
    int unsigned counts[$];
    int unsigned lowest;
    real share;
    string text;
    int unsigned peak;
    int unsigned long_reads;
    aggressor = 1 - victim;
    share = real'(victim_rate) / 256.0;
    program_qos(victim, victim_rate, 8'd1, 16'd256);
    program_qos(aggressor, aggressor_rate, 8'd8, 16'hFFFF);
    set_rt_limit(rt_limit_setting);
    phase_reads.delete();
    port_stream(aggressor, 32'(aggressor) * 16384, 8, 48, 33);
    port_stream(victim, 32'h8000, 8, MAX_READS + 8, 0);
    rt_saturate(40);
    wait_cycles(warmup);

    from_cycle = mon.cycle();
    from_time  = $time;
    sample_load();
    wait_cycles(Window * windows);
    sampling = 0;
    to_cycle = mon.cycle();
    end_streams();

    lowest = '1;
    text   = "";
    for (int w = 0; w < windows; w++) begin
      counts.push_back(share_watch.count(
                       victim, 0, from_cycle + w * Window, from_cycle + (w + 1) * Window));
      text = {text, $sformatf(" %0d", counts[w])};
      if (counts[w] < lowest) lowest = counts[w];
    end
    figure("rt-isolation", $sformatf(
           "victim port %0d (QOS_RATE 0x%04h, weight 1) admissions per %0d-cycle window on channel 0:%s, lowest %0.4f of its share %0.0f (target %0.2f)",
           victim,
           victim_rate,
           Window,
           text,
           real'(lowest) / (share * real'(Window)),
           share * real'(Window),
           FloorFraction
           ));
    figure("rt-isolation", $sformatf(
           "victim port %0d: per cycle on channel 0, victim %0.3f, aggressor port %0d %0.3f (QOS_RATE 0x%04h, weight 8), real-time port %0.3f (QOS_RATE 0x%04h, RT_LIMIT %0d), data-bus utilization channel 0 %0.3f, channel 1 %0.3f",
           victim,
           per_cycle(
               victim, 0, from_cycle, to_cycle
           ),
           aggressor,
           per_cycle(
               aggressor, 0, from_cycle, to_cycle
           ),
           aggressor_rate,
           per_cycle(
               RtPort, 0, from_cycle, to_cycle
           ),
           RtShareRate,
           rt_limit,
           env.device[0].utilization(
               from_cycle, to_cycle
           ),
           env.device[1].utilization(
               from_cycle, to_cycle
           )
           ));
    figure("rt-isolation", $sformatf(
           "victim port %0d: share of the port bytes per model window (ports 0, 1, 2):%s",
           victim,
           window_bytes(
               from_time, $time
           )
           ));
    expect_at_least("rt-isolation", $sformatf("lowest window share of port %0d", victim),
                    real'(lowest) / (share * real'(Window)), FloorFraction);
    check_loaded("rt-isolation");

    check_rt_limit("rt-isolation", phase_reads, rt_limit, peak, long_reads);
    figure("rt-isolation", $sformatf(
           "victim port %0d: real-time port peak %0d beats outstanding (RT_LIMIT %0d), %0d reads",
           victim,
           peak,
           rt_limit,
           phase_reads.size()
           ));
    if (peak + rt_max_beats <= rt_limit) begin
      fy_tb_log::error("rt-isolation", $sformatf(
                       "real-time port never came within %0d beats of RT_LIMIT", rt_max_beats));
    end
    report_latency("rt-isolation", phase_reads, 0);
    check_starvation_latency("rt-isolation", phase_reads, RtStarveBound);
  endtask

  virtual task body();
    setup_share();
    foreach (victim_order[k]) one_victim(victim_order[k]);
  endtask
endclass

// BANDWIDTH SHARE ON P3RT
// Both general ports stream 512-byte bursts over both channels, one write in
// three, with weight 1 and STARVE_BOUND 256:
//   port 0: QOS_RATE 0x0080, 0.5 request per cycle,
//   port 1: QOS_RATE 0x0040, 0.25 request per cycle.
// The real-time port reads 1 to 16 beats over both channels, first with
// RT_LIMIT 32 and then with RT_LIMIT 16 (share-limit16 runs only the second).
// In each of these phases every general port must be admitted at least 95%
// of its rate in every 10,000-cycle window, every real-time read must meet
// the starvation limit and every AR RT_LIMIT.
// A last phase slows the real-time R channel to half and mixes in reads of
// 32 beats against RT_LIMIT 16. It checks only RT_LIMIT, the rule for reads
// longer than the limit, and the data.
class fy_test_share extends fy_test_share_frame;
  longint warmup = 4000;
  int windows = 2;
  logic [15:0] rate[2] = '{16'h0080, 16'h0040};
  int unsigned limits[$] = '{32, 16};

  function new(fy_tb_env env);
    super.new(env);
    min_checked  = 5000;
    rt_max_beats = 16;
    rt_channel0  = 0;
  endfunction

  task one_phase(int unsigned limit);
    longint from_cycle;
    longint to_cycle;
    time from_time;
    int unsigned count;
    int unsigned lowest[2];
    real expected;
    string text[2];
    int unsigned peak;
    int unsigned long_reads;
    set_rt_limit(limit);
    phase_reads.delete();
    for (int port = 0; port < 2; port++) port_stream(port, 32'(port) * 16384, 16, 48, 33);
    rt_saturate(limit + 8);
    wait_cycles(warmup);

    from_cycle = mon.cycle();
    from_time  = $time;
    sample_load();
    wait_cycles(Window * windows);
    sampling = 0;
    to_cycle = mon.cycle();
    end_streams();

    for (int port = 0; port < 2; port++) begin
      expected = real'(rate[port]) / 256.0 * real'(Window);
      lowest[port] = '1;
      text[port] = "";
      for (int w = 0; w < windows; w++) begin
        count = share_watch.count(port, -1, from_cycle + w * Window, from_cycle + (w + 1) * Window);
        text[port] = {text[port], $sformatf(" %0d", count)};
        if (count < lowest[port]) lowest[port] = count;
      end
      figure("share", $sformatf(
             "RT_LIMIT %0d: port %0d (QOS_RATE 0x%04h) admissions per %0d-cycle window, both channels:%s, lowest %0.4f of its rate %0.0f (target %0.2f)",
             limit,
             port,
             rate[port],
             Window,
             text[port],
             real'(lowest[port]) / expected,
             expected,
             FloorFraction
             ));
      expect_at_least("share", $sformatf(
                      "RT_LIMIT %0d: lowest window share of port %0d", limit, port),
                      real'(lowest[port]) / expected, FloorFraction);
    end
    figure("share", $sformatf(
           "RT_LIMIT %0d: requests per cycle, port 0 %0.3f, port 1 %0.3f, real-time port %0.3f (QOS_RATE 0x%04h), data-bus utilization channel 0 %0.3f, channel 1 %0.3f",
           limit,
           per_cycle(
               0, -1, from_cycle, to_cycle
           ),
           per_cycle(
               1, -1, from_cycle, to_cycle
           ),
           per_cycle(
               RtPort, -1, from_cycle, to_cycle
           ),
           RtShareRate,
           env.device[0].utilization(
               from_cycle, to_cycle
           ),
           env.device[1].utilization(
               from_cycle, to_cycle
           )
           ));
    figure("share", $sformatf(
           "RT_LIMIT %0d: share of the port bytes per model window (ports 0, 1, 2):%s",
           limit,
           window_bytes(
               from_time, $time
           )
           ));
    check_loaded("share");

    check_rt_limit("share", phase_reads, limit, peak, long_reads);
    figure("share", $sformatf(
           "RT_LIMIT %0d: real-time port peak %0d beats outstanding, %0d reads",
           limit,
           peak,
           phase_reads.size()
           ));
    if (peak + rt_max_beats <= limit) begin
      fy_tb_log::error("share", $sformatf(
                       "RT_LIMIT %0d: real-time port never came within %0d beats of the limit",
                       limit,
                       rt_max_beats
                       ));
    end
    report_latency("share", phase_reads, 0);
    check_starvation_latency("share", phase_reads, RtStarveBound);
  endtask

  task long_read_phase();
    int unsigned peak;
    int unsigned long_reads;
    set_rt_limit(16);
    phase_reads.delete();
    env.master[RtPort].r_ready_pct = 50;
    for (int port = 0; port < 2; port++) port_stream(port, 32'(port) * 16384, 16, 48, 33);
    rt_saturate(24, 10, 32);
    wait_cycles(8000);
    end_streams();
    env.master[RtPort].r_ready_pct = 100;
    check_rt_limit("share", phase_reads, 16, peak, long_reads);
    figure("share", $sformatf(
           "RT_LIMIT 16, real-time R channel ready half the time: peak %0d beats outstanding, %0d reads of which %0d of 32 beats",
           peak,
           phase_reads.size(),
           long_reads
           ));
    if (long_reads == 0) fy_tb_log::error("share", "no read longer than RT_LIMIT accepted");
  endtask

  virtual task body();
    setup_share();
    program_qos(0, rate[0], 8'd1, 16'd256);
    program_qos(1, rate[1], 8'd1, 16'd256);
    foreach (limits[k]) one_phase(limits[k]);
    long_read_phase();
  endtask
endclass

// REAL-TIME PORT FAR OVER ITS BUDGET
// The general ports stream as in share (QOS_RATE 0x0080 and 0x0040, weight
// 1, STARVE_BOUND 256). The real-time port reads 1 to 16 beats over both
// channels with RT_LIMIT 32 and every read urgent, against QOS_RATE 0x0020,
// QOS_BURST 32 and STARVE_BOUND 64, so it offers several times its budget.
// Every general port must be admitted at least 95% of its rate in every
// 10,000-cycle window, and every real-time read must complete within the
// starvation limit of its own STARVE_BOUND.
class fy_test_rt_over_budget extends fy_test_share_frame;
  longint warmup = 4000;
  int windows = 2;
  logic [15:0] rate[2] = '{16'h0080, 16'h0040};
  logic [15:0] rt_rate = 16'h0020;
  logic [15:0] rt_burst = 16'd32;
  int unsigned rt_starve_bound = 64;

  function new(fy_tb_env env);
    super.new(env);
    min_checked  = 5000;
    rt_max_beats = 16;
    rt_channel0  = 0;
  endfunction

  virtual task body();
    longint from_cycle;
    longint to_cycle;
    int unsigned count;
    int unsigned lowest;
    real expected;
    string text;
    int unsigned peak;
    int unsigned long_reads;
    setup_share();
    program_qos(0, rate[0], 8'd1, 16'd256);
    program_qos(1, rate[1], 8'd1, 16'd256);
    program_rt_qos(rt_rate, rt_burst, 16'(rt_starve_bound));
    set_rt_limit(32);
    phase_reads.delete();
    for (int port = 0; port < 2; port++) port_stream(port, 32'(port) * 16384, 16, 48, 33);
    rt_saturate(40);
    wait_cycles(warmup);

    from_cycle = mon.cycle();
    sample_load();
    wait_cycles(Window * windows);
    sampling = 0;
    to_cycle = mon.cycle();
    end_streams();

    for (int port = 0; port < 2; port++) begin
      expected = real'(rate[port]) / 256.0 * real'(Window);
      lowest = '1;
      text = "";
      for (int w = 0; w < windows; w++) begin
        count = share_watch.count(port, -1, from_cycle + w * Window, from_cycle + (w + 1) * Window);
        text = {text, $sformatf(" %0d", count)};
        if (count < lowest) lowest = count;
      end
      figure("rt-over-budget", $sformatf(
             "port %0d (QOS_RATE 0x%04h) admissions per %0d-cycle window, both channels:%s, lowest %0.4f of its rate %0.0f (target %0.2f)",
             port, rate[port], Window, text, real'(lowest) / expected, expected, FloorFraction));
      expect_at_least("rt-over-budget", $sformatf("lowest window share of port %0d", port),
                      real'(lowest) / expected, FloorFraction);
    end
    figure("rt-over-budget", $sformatf(
           "requests per cycle, port 0 %0.3f, port 1 %0.3f, real-time port %0.3f (QOS_RATE 0x%04h), data-bus utilization channel 0 %0.3f, channel 1 %0.3f",
           per_cycle(0, -1, from_cycle, to_cycle), per_cycle(1, -1, from_cycle, to_cycle),
           per_cycle(RtPort, -1, from_cycle, to_cycle), rt_rate,
           env.device[0].utilization(from_cycle, to_cycle),
           env.device[1].utilization(from_cycle, to_cycle)));
    check_loaded("rt-over-budget");
    check_rt_limit("rt-over-budget", phase_reads, rt_limit, peak, long_reads);
    figure("rt-over-budget", $sformatf(
           "real-time port peak %0d beats outstanding (RT_LIMIT %0d), %0d reads", peak, rt_limit,
           phase_reads.size()));
    report_latency("rt-over-budget", phase_reads, 0);
    check_starvation_latency("rt-over-budget", phase_reads, rt_starve_bound);
  endtask
endclass

// SHARE TEST SELECTION
function automatic fy_test fy_make_share_test(string name, fy_tb_env env);
  fy_test_rt_isolation rt_isolation;
  fy_test_share share;
  fy_test_rt_over_budget over_budget;
  case (name)
    "rt-over-budget": begin
      over_budget = new(env);
      return over_budget;
    end
    "rt-isolation": begin
      rt_isolation = new(env);
      return rt_isolation;
    end
    "rt-isolation-reverse": begin
      rt_isolation = new(env);
      rt_isolation.victim_order = '{1, 0};
      return rt_isolation;
    end
    "rt-isolation-limit8": begin
      rt_isolation = new(env);
      rt_isolation.rt_limit_setting = 8;
      void'($value$plusargs("iso_rt_limit=%d", rt_isolation.rt_limit_setting));
      return rt_isolation;
    end
    "share": begin
      share = new(env);
      return share;
    end
    "share-limit16": begin
      share = new(env);
      share.limits = '{16};
      return share;
    end
    default: return fy_make_isolation_test(name, env);
  endcase
endfunction
