// PORT ISOLATION, EVERY PORT AS THE VICTIM (P4)
// One port is the victim and the three others saturate. Every port works on
// channel 0 only, in 256-byte bursts through its own row of the share watch,
// so all four contend for the admissions of one channel and meet in the same
// banks as row misses. Each stream starts at a place of its row drawn from
// the seed. Programmed rates per port:
//   victim: reads, QOS_RATE 0x0040 (0.25 request per cycle), weight 1,
//     STARVE_BOUND 256,
//   each aggressor: QOS_RATE 0x0010 (0.0625), weight 8, STARVE_BOUND 65535,
//     so it runs over budget.
// isolation-read-p<n> runs aggressors that only read and isolation-rw-p<n>
// aggressors with one write in three, with port n as the victim. The rates
// add up to 0.4375 request per cycle on channel 0. The data bus of channel 0
// carried 0.983 to 1.000 column commands per cycle in the read mix and 0.815
// to 0.855 in the mix with writes (make top-isolation-read-p<n> and
// top-isolation-rw-p<n>, seeds 1 to 3, every victim), so the programmed rates
// fit in what the channel carries and the victim's share is owed in full.
// Each run checks that again against its own measured utilization and fails
// when the rates exceed it.
// The victim must be admitted at least 95% of its share (2,375 column
// commands on its rows) in each of two 10,000-cycle windows after a warm-up
// of 5,000 cycles.
class fy_test_isolation_ports extends fy_test_perf;
  localparam longint Window = 10000;  // cycles at SP0
  localparam real FloorFraction = 0.95;
  localparam logic [15:0] VictimRate = 16'h0040;
  localparam logic [15:0] AggressorRate = 16'h0010;
  localparam logic [7:0] VictimWeight = 8'd1;
  localparam logic [7:0] AggressorWeight = 8'd8;
  localparam logic [15:0] VictimStarveBound = 16'd256;
  localparam logic [15:0] AggressorStarveBound = 16'hFFFF;

  string name;
  longint warmup = 5000;
  int windows = 2;
  int victim;
  int unsigned write_pct;  // aggressor bursts that write, per hundred
  fy_share_watch share_watch;

  // OFFERED LOAD
  bit sampling;
  int unsigned samples;
  int unsigned loaded[MAX_PORTS];

  function new(fy_tb_env env, string name, int victim, int unsigned write_pct);
    super.new(env);
    this.name = name;
    this.victim = victim;
    this.write_pct = write_pct;
    min_checked = 5000;
  endfunction

  function real rate_value(logic [15:0] rate);
    return real'(rate) / 256.0;
  endfunction

  task program_qos(int port, logic [15:0] rate, logic [7:0] weight, logic [15:0] starve_bound);
    set_port_reg(port, REG_QOS_RATE, {16'h0, rate});
    set_port_reg(port, REG_QOS_WEIGHT, {18'h0, 6'd16, weight});
    set_port_reg(port, REG_STARVE_BOUND, {16'h0, starve_bound});
  endtask

  // Sequential 256-byte bursts every 512 bytes of the port's row, so every
  // burst stays on channel 0.
  task channel0_stream(int port, int unsigned offset, int depth, int unsigned stream_write_pct);
    fork
      begin
        int unsigned serial;
        serial = 0;
        streams_running++;
        while (!stop_streams) begin
          while (env.master[port].pending() < depth && !stop_streams) begin
            fy_axi_txn txn;
            txn = new();
            txn.write = ($urandom % 100 < stream_write_pct);
            txn.id = AXI_ID_W'(serial % 16);
            txn.addr = share_watch.row_addr(port) + offset;
            txn.len = 7;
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

  // A port counts as loaded with eight or more bursts offered or
  // outstanding.
  task sample_load();
    samples = 0;
    foreach (loaded[port]) loaded[port] = 0;
    sampling = 1;
    fork
      while (sampling) begin
        samples++;
        for (int port = 0; port < env.num_ports; port++) begin
          if (env.master[port].pending() >= 8) loaded[port]++;
        end
        #200ns;
      end
    join_none
  endtask

  function real per_cycle(int port, longint from_cycle, longint to_cycle);
    return real'(share_watch.count(port, 0, from_cycle, to_cycle)) / real'(to_cycle - from_cycle);
  endfunction

  virtual task body();
    longint from_cycle;
    longint to_cycle;
    int unsigned count;
    int unsigned lowest;
    int unsigned offset;
    real expected;
    real programmed;
    real utilization;
    string counts;
    string others;

    env.bringup();
    start_monitor();
    ensure_sp0();
    if (env.num_ports != MAX_PORTS) fy_tb_log::error(name, "the isolation cases need the P4 bench");
    share_watch = new(env);
    share_watch.run();
    for (int port = 0; port < env.num_ports; port++) env.fill(share_watch.row_addr(port), 65536);
    saturate_ports();

    // Programming and streams
    for (int port = 0; port < env.num_ports; port++) begin
      offset = 512 * fy_urand_range(0, 127);
      if (port == victim) begin
        program_qos(port, VictimRate, VictimWeight, VictimStarveBound);
        channel0_stream(port, offset, MAX_READS + 8, 0);
      end else begin
        program_qos(port, AggressorRate, AggressorWeight, AggressorStarveBound);
        channel0_stream(port, offset, 48, write_pct);
      end
    end
    wait_cycles(warmup);

    from_cycle = mon.cycle();
    sample_load();
    wait_cycles(Window * windows);
    sampling = 0;
    to_cycle = mon.cycle();
    end_streams();

    // Victim per window
    expected = rate_value(VictimRate) * real'(Window);
    lowest   = '1;
    counts   = "";
    for (longint w = 0; w < windows; w++) begin
      count  = share_watch.count(victim, 0, from_cycle + w * Window, from_cycle + (w + 1) * Window);
      counts = {counts, $sformatf(" %0d", count)};
      if (count < lowest) lowest = count;
    end
    figure(name, $sformatf(
           "victim port %0d (QOS_RATE 0x%04h, weight 1) admissions per %0d-cycle window on channel 0:%s, lowest %0.4f of its share %0.0f (target %0.2f)",
           victim,
           VictimRate,
           Window,
           counts,
           real'(lowest) / expected,
           expected,
           FloorFraction
           ));

    // Channel load against the programmed rates
    programmed = rate_value(VictimRate) + real'(env.num_ports - 1) * rate_value(AggressorRate);
    utilization = env.device[0].utilization(from_cycle, to_cycle);
    others = "";
    for (int port = 0; port < env.num_ports; port++) begin
      if (port == victim) continue;
      others = {others, $sformatf(" port %0d %0.3f", port, per_cycle(port, from_cycle, to_cycle))};
    end
    figure(name, $sformatf(
           "victim port %0d: per cycle on channel 0, victim %0.3f, aggressors%s (QOS_RATE 0x%04h, weight 8, %0d%% writes), programmed rates %0.4f, data-bus utilization channel 0 %0.3f",
           victim,
           per_cycle(
               victim, from_cycle, to_cycle
           ),
           others,
           AggressorRate,
           write_pct,
           programmed,
           utilization
           ));

    expect_at_least(name, $sformatf("lowest window share of port %0d", victim),
                    real'(lowest) / expected, FloorFraction);
    if (programmed > utilization) begin
      fy_tb_log::error(name, $sformatf(
                       "victim port %0d: programmed rates %0.4f exceed the channel 0 utilization %0.4f, so the case does not test the share",
                       victim,
                       programmed,
                       utilization
                       ));
    end
    for (int port = 0; port < env.num_ports; port++) begin
      if (real'(loaded[port]) < 0.9 * real'(samples)) begin
        fy_tb_log::error(name, $sformatf(
                         "victim port %0d: port %0d loaded in only %0d of %0d samples",
                         victim,
                         port,
                         loaded[port],
                         samples
                         ));
      end
    end
  endtask
endclass

// PORT ISOLATION WITH DEADLINES (P4)
// Every port has QOS_RATE 0x0040, QOS_BURST 64 and weight 1. The three
// saturating ports have PORT_DEADLINE 8, and URGENCY.THRESH is 16 with
// QUEUE_WAIT 1024, so each of their requests admitted within budget is
// urgent from its admission. They issue aligned 2-beat INCR bursts anywhere
// in the 4 GB space outside the victim's rows, up to 32 reads and 24 writes
// outstanding each, ports 0 and 2 two reads in three and port 1 two writes
// in three. Port 3 reads sequential 8-beat bursts from 0x04000000 over both
// channels, up to 48 outstanding. It must get at least 95% of its share
// (2,375 column commands on its rows over both channels) in each of four
// 10,000-cycle windows after a warm-up of 5,000 cycles.
class fy_test_isolation_deadline extends fy_test_isolation_ports;
  localparam logic [15:0] PortRate = 16'h0040;
  localparam logic [15:0] PortBurst = 16'd64;
  localparam logic [7:0] PortWeight = 8'd1;
  localparam logic [15:0] PortStarveBound = 16'd256;  // reset value
  localparam int unsigned UrgencyThresh = 16;
  localparam int unsigned QueueWait = 1024;
  localparam logic [AXI_ADDR_W-1:0] VictimBase = 32'h0400_0000;
  localparam int unsigned VictimBytes = 512 * 1024;  // filled, then read round
  localparam int unsigned VictimReads = 48;
  localparam int unsigned PairReads = 32;
  localparam int unsigned PairWrites = 24;

  int unsigned aggressor_deadline = 8;

  // +aggressor_deadline overrides PORT_DEADLINE of the saturating ports, to
  // see the same traffic without urgency.
  function new(fy_tb_env env, string name);
    super.new(env, name, MAX_PORTS - 1, 0);
    windows = 4;
    void'($value$plusargs("aggressor_deadline=%d", aggressor_deadline));
  endfunction

  virtual task body();
    longint from_cycle;
    longint to_cycle;
    int unsigned count;
    int unsigned lowest;
    int lowest_window;
    real expected;
    real programmed;
    string counts;

    env.bringup();
    start_monitor();
    ensure_sp0();
    if (env.num_ports != MAX_PORTS) fy_tb_log::error(name, "the isolation cases need the P4 bench");

    // The victim's rows are 0x0400 to 0x040F
    share_watch = new(env);
    share_watch.row_base[0] = share_watch.row_base[victim];
    share_watch.row_base[victim] = 32'(VictimBase[31:16]);
    share_watch.run();
    env.fill(VictimBase, VictimBytes);
    saturate_ports();

    // Programming and streams
    env.reg_write(REG_URGENCY, {16'(QueueWait), 8'h0, 8'(UrgencyThresh)});
    for (int port = 0; port < env.num_ports; port++) begin
      program_qos(port, PortRate, PortWeight, PortStarveBound);
      set_port_reg(port, REG_QOS_BURST, {16'h0, PortBurst});
      if (port != victim) set_port_reg(port, REG_PORT_DEADLINE, 32'(aggressor_deadline));
    end
    for (int port = 0; port < env.num_ports; port++) begin
      if (port == victim) continue;
      pair_stream(port, (port % 2 == 0) ? 67 : 33, PairReads, PairWrites, VictimBase,
                  share_watch.row_count * 65536);
    end
    env.master[victim].max_reads = VictimReads;
    stream(victim, VictimBase, VictimBytes, 0, 0, VictimReads + 8, 0, 8);
    wait_cycles(warmup);

    from_cycle = mon.cycle();
    sample_load();
    wait_cycles(Window * windows);
    sampling = 0;
    to_cycle = mon.cycle();
    end_streams();

    // Victim per window
    expected = rate_value(PortRate) * real'(Window);
    lowest = '1;
    lowest_window = -1;
    counts = "";
    for (longint w = 0; w < windows; w++) begin
      count = share_watch.count(victim, -1, from_cycle + w * Window, from_cycle + (w + 1) * Window);
      counts = {counts, $sformatf(" %0d", count)};
      if (count < lowest) begin
        lowest = count;
        lowest_window = int'(w);
      end
    end
    figure(name, $sformatf(
           "victim port %0d (QOS_RATE 0x%04h, weight 1) column commands per %0d-cycle window on both channels:%s, worst window %0d at %0.4f of its share %0.0f (target %0.2f)",
           victim,
           PortRate,
           Window,
           counts,
           lowest_window,
           real'(lowest) / expected,
           expected,
           FloorFraction
           ));

    // Channel load, reported only. The utilization depends on how the
    // victim's row hits are served, so it is no condition of the share.
    programmed = real'(env.num_ports) * rate_value(PortRate);
    figure(name, $sformatf(
           "victim port %0d: %0.3f per cycle on both channels, aggressors with PORT_DEADLINE %0d and URGENCY.THRESH %0d, programmed rates %0.4f per cycle, data-bus utilization %0.3f and %0.3f",
           victim,
           real'(share_watch.count(
               victim, -1, from_cycle, to_cycle
           )) / real'(to_cycle - from_cycle),
           aggressor_deadline,
           UrgencyThresh,
           programmed,
           env.device[0].utilization(
               from_cycle, to_cycle
           ),
           env.device[1].utilization(
               from_cycle, to_cycle
           )
           ));

    expect_at_least(name, $sformatf("lowest window share of port %0d", victim),
                    real'(lowest) / expected, FloorFraction);
    for (int port = 0; port < env.num_ports; port++) begin
      if (real'(loaded[port]) < 0.9 * real'(samples)) begin
        fy_tb_log::error(name, $sformatf(
                         "port %0d loaded in only %0d of %0d samples", port, loaded[port], samples
                         ));
      end
    end
  endtask
endclass

// ISOLATION TEST SELECTION
function automatic fy_test fy_make_isolation_test(string name, fy_tb_env env);
  fy_test_isolation_ports isolation;
  fy_test_isolation_deadline isolation_deadline;
  if (name == "isolation-deadline") begin
    isolation_deadline = new(env, name);
    return isolation_deadline;
  end
  for (int victim = 0; victim < MAX_PORTS; victim++) begin
    if (name == $sformatf("isolation-read-p%0d", victim)) begin
      isolation = new(env, name, victim, 0);
      return isolation;
    end
    if (name == $sformatf("isolation-rw-p%0d", victim)) begin
      isolation = new(env, name, victim, 33);
      return isolation;
    end
  end
  return fy_make_drain_test(name, env);
endfunction
