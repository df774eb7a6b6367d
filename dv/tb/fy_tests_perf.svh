// REGISTERS USED BY THE PERFORMANCE AND SWITCH TESTS
localparam logic [11:0] REG_CMD = 12'h008;
localparam logic [11:0] REG_REFCFG = 12'h020;
localparam logic [11:0] REG_QOS_RATE = 12'h000;  // per port, from REG_PORT_BASE
localparam logic [11:0] REG_QOS_BURST = 12'h004;
localparam logic [11:0] REG_QOS_WEIGHT = 12'h008;
localparam logic [11:0] REG_STARVE_BOUND = 12'h00C;
localparam logic [11:0] REG_PORT_DEADLINE = 12'h010;
localparam logic [31:0] CTRL_DRAIN_MODE = 32'h04;
localparam logic [31:0] STATUS_SWITCH_BUSY = 32'h08;
localparam logic [31:0] STATUS_CMD_PENDING = 32'h200;
localparam logic [1:0] CMD_OP_SWITCH = 2'd1;
localparam real CclkPeriodNs[NUM_SP] = '{3.125, 6.25, 12.5};

// One frequency switch as seen at the PHY and handshake ports.
class fy_switch_record;
  bit drain;
  int from_sp;
  int to_sp;
  longint cmd_cycle;  // APB write of CMD done
  longint last_col;  // last RD or WR before SRE
  longint sre_cycle = -1;  // first SRE of either channel
  longint sre_last = -1;  // SRE of the later channel
  longint phy_req_cycle = -1;  // first rise of a PHY request
  longint srx_cycle = -1;
  longint end_cycle = -1;  // first RD or WR after SRX
  longint start_cycle;
  longint raw;
  longint excused;
  longint overhead = -1;
  longint from_cmd = -1;  // the same, counted from the CMD write
  bit excused_at[longint];  // cycles spent in a programmed wait or a handshake

  function void mark(longint from_cycle, longint cycles);
    for (longint c = from_cycle; c < from_cycle + cycles; c++) excused_at[c] = 1'b1;
  endfunction

  // Overhead by the specification's rule. The start is the later of the
  // cycle after the last column command and the cycle the command was
  // written, so it never falls after the true start by more than the issue
  // pipeline.
  function void compute();
    start_cycle = (last_col + 1 > cmd_cycle) ? last_col + 1 : cmd_cycle;
    raw = end_cycle - start_cycle;
    excused = 0;
    foreach (excused_at[c]) if (c >= start_cycle && c < end_cycle) excused++;
    overhead = raw - excused;
    from_cmd = end_cycle - cmd_cycle;
    foreach (excused_at[c]) if (c >= cmd_cycle && c < end_cycle) from_cmd--;
  endfunction

  function string describe();
    return $sformatf(
        "%s SP%0d->SP%0d: start %0d (cmd %0d, last column %0d), SRE %0d and %0d, PHY request %0d, SRX %0d, first column %0d, raw %0d, waits and handshakes %0d, overhead %0d (%0d from the CMD write)",
        drain ? "drain" : "hold", from_sp, to_sp, start_cycle, cmd_cycle, last_col, sre_cycle,
        sre_last, phy_req_cycle, srx_cycle, end_cycle, raw, excused, overhead, from_cmd);
  endfunction
endclass

// Watches both channels on every controller clock edge, after the device
// models have taken it.
class fy_perf_monitor;
  fy_tb_env env;

  // ROW RANGE TAGGING
  int unsigned tag_row_low = 1;
  int unsigned tag_row_high = 0;
  longint tagged_cycles[$];  // column commands of the tagged rows, both channels

  // REFRESH OWED
  // Refreshes due since the REFab of initialization, in REFpb units, minus
  // those issued. A REFab counts as a full round of sixteen.
  real refresh_due[NUM_CHANNELS];
  bit refresh_started[NUM_CHANNELS];
  real owed_max[NUM_CHANNELS];

  // READ COMMANDS
  longint rd_cycles[NUM_CHANNELS][$];
  longint sre_cycles[NUM_CHANNELS][$];
  longint srx_cycles[NUM_CHANNELS][$];

  // CLOCK GAPS
  realtime last_edge_time;
  realtime longest_gap;
  realtime longest_gap_at;

  // SWITCH METER
  fy_switch_record current;
  fy_switch_record done_records[$];
  int unsigned mrw_delay[NUM_SP];
  longint last_col_any = -1;
  longint phy_req_rise[NUM_CHANNELS];
  longint phy_req_fall[NUM_CHANNELS];
  longint clk_req_rise;
  longint clk_req_fall;

  function new(fy_tb_env env);
    this.env = env;
    foreach (refresh_due[ch]) begin
      refresh_due[ch] = 0.0;
      refresh_started[ch] = 0;
      owed_max[ch] = 0.0;
    end
    foreach (mrw_delay[sp]) mrw_delay[sp] = 0;
    current = null;
    longest_gap = 0;
  endfunction

  function longint cycle();
    return env.device[0].cycle;
  endfunction

  function real owed(int ch);
    fy_device dev;
    dev = env.device[ch];
    if (!refresh_started[ch]) return 0.0;
    return refresh_due[ch] - real'(dev.n_refpb) - 16.0 * real'(dev.n_refab);
  endfunction

  task run();
    fork
      forever begin
        @(posedge env.clk_vif.cclk);
        #1;
        on_edge();
      end
      handshakes();
    join_none
  endtask

  function void on_edge();
    realtime now;
    now = $realtime;
    if (last_edge_time > 0 && now - last_edge_time > longest_gap) begin
      longest_gap = now - last_edge_time;
      longest_gap_at = now;
    end
    last_edge_time = now;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) channel_edge(ch);
  endfunction

  function void channel_edge(int ch);
    fy_device dev;
    longint c;
    bit column;
    dev = env.device[ch];
    c = dev.cycle;
    column = (dev.last_rd == c) || (dev.last_wr == c);

    // Refresh due, counted from the first REFab and not in self-refresh
    if (!refresh_started[ch] && dev.n_refab > 0) begin
      refresh_started[ch] = 1;
      refresh_due[ch] = 16.0 * real'(dev.n_refab);
    end else if (refresh_started[ch] && !dev.self_refresh && dev.last_sre != c) begin
      refresh_due[ch] += 1.0 / real'(dev.tm.t_refipb == 0 ? 1 : dev.tm.t_refipb);
    end
    if (owed(ch) > owed_max[ch]) owed_max[ch] = owed(ch);

    if (dev.last_rd == c) rd_cycles[ch].push_back(c);
    if (dev.last_sre == c) sre_cycles[ch].push_back(c);
    if (dev.last_srx == c) srx_cycles[ch].push_back(c);

    // Column commands on the tagged rows
    if (column && tag_row_high >= tag_row_low) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if ((dev.rd_at[b] == c || dev.wr_at[b] == c) && int'(dev.open_row[b]) >= tag_row_low &&
            int'(dev.open_row[b]) <= tag_row_high) begin
          tagged_cycles.push_back(c);
        end
      end
    end

    if (current != null) meter_edge(dev, c, column);
    if (column) last_col_any = c;
  endfunction

  // Programmed waits of the commands of this edge, at the table the device
  // runs at.
  function void meter_edge(fy_device dev, longint c, bit column);
    fy_switch_record r;
    r = current;
    if (column) begin
      if (r.sre_cycle < 0) r.last_col = c;
      else if (r.srx_cycle >= 0 && r.end_cycle < 0) r.end_cycle = c;
    end
    if (dev.last_pre == c || dev.last_preab == c) r.mark(c, dev.tm.t_rp);
    if (dev.last_refpb == c) r.mark(c, dev.tm.t_rfcpb);
    if (dev.last_refab == c) r.mark(c, dev.tm.t_rfcab);
    if (dev.last_mrw == c) begin
      r.mark(c, (dev.tm.t_mrw > dev.tm.t_mrd ? dev.tm.t_mrw : dev.tm.t_mrd) + mrw_delay[r.to_sp]);
    end
    if (dev.last_sre == c) begin
      r.mark(c, dev.tm.t_sr);
      if (r.sre_cycle < 0) r.sre_cycle = c;
      r.sre_last = c;
    end
    if (dev.last_srx == c) begin
      r.mark(c, dev.tm.t_xsr);
      if (r.sre_cycle >= 0 && r.srx_cycle < 0) r.srx_cycle = c;
    end
    if (r.end_cycle >= 0) begin
      r.compute();
      done_records.push_back(r);
      current = null;
    end
  endfunction

  // Handshake latencies, request to acknowledge in both phases, in edges of
  // the controller clock.
  task handshakes();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      automatic int k = ch;
      fork
        forever begin
          @(posedge env.phy_vif[k].req);
          phy_req_rise[k] = cycle();
          if (current != null && current.phy_req_cycle < 0) current.phy_req_cycle = cycle();
        end
        forever begin
          @(posedge env.phy_vif[k].ack);
          if (current != null) current.mark(phy_req_rise[k], cycle() - phy_req_rise[k]);
        end
        forever begin
          @(negedge env.phy_vif[k].req);
          phy_req_fall[k] = cycle();
        end
        forever begin
          @(negedge env.phy_vif[k].ack);
          if (current != null) current.mark(phy_req_fall[k], cycle() - phy_req_fall[k]);
        end
      join_none
    end
    fork
      forever begin
        @(posedge env.clk_vif.req);
        clk_req_rise = cycle();
      end
      forever begin
        @(posedge env.clk_vif.ack);
        if (current != null) current.mark(clk_req_rise, cycle() - clk_req_rise);
      end
      forever begin
        @(negedge env.clk_vif.req);
        clk_req_fall = cycle();
      end
      forever begin
        @(negedge env.clk_vif.ack);
        if (current != null) current.mark(clk_req_fall, cycle() - clk_req_fall);
      end
    join_none
  endtask

  // Starts a switch record just after the CMD write completed.
  function void arm(bit drain, int from_sp, int to_sp);
    current = new();
    current.drain = drain;
    current.from_sp = from_sp;
    current.to_sp = to_sp;
    current.cmd_cycle = cycle();
    current.last_col = last_col_any;
  endfunction

  function int unsigned count_tagged(longint from_cycle, longint to_cycle);
    int unsigned n;
    n = 0;
    foreach (tagged_cycles[k]) if (tagged_cycles[k] >= from_cycle && tagged_cycles[k] < to_cycle) n++;
    return n;
  endfunction
endclass

// Frame of the performance, switch and review-case tests.
class fy_test_perf extends fy_test;
  fy_perf_monitor mon;
  bit stop_streams;
  int unsigned streams_running;
  int unsigned pair_read_pct[MAX_PORTS];  // of pair_stream
  longint cmd_cycle;  // controller cycle at which the last CMD write completed

  function new(fy_tb_env env);
    super.new(env);
    stop_streams = 0;
    streams_running = 0;
  endfunction

  task start_monitor();
    mon = new(env);
    for (int sp = 0; sp < NUM_SP; sp++) begin
      logic [31:0] entry;
      env.reg_read(REG_MRW_BASE + 12'(sp * 'h40), entry);
      mon.mrw_delay[sp] = entry[23:16];
    end
    mon.run();
  endtask

  task wait_cycles(longint cycles);
    longint target;
    target = mon.cycle() + cycles;
    while (mon.cycle() < target) @(posedge env.clk_vif.cclk);
  endtask

  // Ports that never pause and always take responses.
  function void saturate_ports();
    for (int port = 0; port < env.num_ports; port++) begin
      env.master[port].aw_gap_pct  = 0;
      env.master[port].w_gap_pct   = 0;
      env.master[port].ar_gap_pct  = 0;
      env.master[port].b_ready_pct = 100;
      env.master[port].r_ready_pct = 100;
    end
  endfunction

  task set_port_reg(int port, logic [11:0] offset, logic [31:0] value);
    env.reg_write(REG_PORT_BASE + REG_PORT_STRIDE * 12'(port) + offset, value);
  endtask

  // SET POINTS
  task read_status(output logic [31:0] status);
    env.reg_read(REG_STATUS, status);
  endtask

  task current_sp(output int sp);
    logic [31:0] status;
    read_status(status);
    sp = int'(status[1:0]);
  endtask

  function logic [31:0] cmd_value(int sp);
    return {26'h0, 2'(sp), 2'b00, CMD_OP_SWITCH};
  endfunction

  // Writes CMD and waits until STATUS shows the target with no switch
  // running. With measure set, the switch is recorded by the monitor.
  task switch_to(int sp, bit measure = 0, time limit = 200us);
    logic [31:0] status;
    int from_sp;
    time started;
    bit drain;
    drain = (env.ctrl_value & CTRL_DRAIN_MODE) != 0;
    current_sp(from_sp);
    env.reg_write(REG_CMD, cmd_value(sp));
    cmd_cycle = mon.cycle();
    if (measure) mon.arm(drain, from_sp, sp);
    started = $time;
    do begin
      #200ns;
      read_status(status);
    end while (!(int'(status[1:0]) == sp && (status & (STATUS_SWITCH_BUSY | STATUS_CMD_PENDING)) == 0)
               && $time - started < limit);
    if (int'(status[1:0]) != sp || (status & STATUS_SWITCH_BUSY) != 0) begin
      fy_tb_log::error("switch", $sformatf(
                       "no switch from SP%0d to SP%0d within %0t, STATUS %08h", from_sp, sp, limit,
                       status));
    end
    if (env.clk_vif.cur_sp !== 2'(sp)) begin
      fy_tb_log::error("switch", $sformatf(
                       "cclk at SP%0d after a switch to SP%0d", env.clk_vif.cur_sp, sp));
    end
  endtask

  // Moves to SP0 when initialization booted elsewhere.
  task ensure_sp0();
    int sp;
    current_sp(sp);
    if (sp != 0) switch_to(0);
  endtask

  // STREAMS
  // Sequential bursts of beats, 2 KB by default, through a buffer, kept at
  // depth bursts offered or outstanding on the port.
  task stream(int port, logic [AXI_ADDR_W-1:0] base, int unsigned bytes, int unsigned offset,
              bit write, int depth, int unsigned write_pct = 0, int beats = 64);
    fork
      begin
        int unsigned serial;
        serial = 0;
        streams_running++;
        while (!stop_streams) begin
          while (env.master[port].pending() < depth && !stop_streams) begin
            fy_axi_txn txn;
            txn = new();
            txn.write = write || ($urandom % 100 < write_pct);
            txn.id = AXI_ID_W'(serial % 16);
            txn.addr = base + offset;
            txn.len = AXI_LEN_W'(beats - 1);
            if (txn.write) txn.fill_payload(0);
            env.master[port].submit(txn);
            offset = (offset + 32 * beats) % bytes;
            serial++;
          end
          @(negedge env.axi_vif[port].aclk);
        end
        streams_running--;
      end
    join_none
  endtask

  // Aligned INCR bursts of beats (2 by default) with full strobes anywhere
  // in the 4 GB space outside [skip_base, skip_base + skip_bytes) and with
  // the address bits of clear_bits cleared, with at most reads and writes
  // outstanding on the port. Two bursts are kept waiting for their address
  // handshake, so the mix follows pair_read_pct even while one kind is held
  // at its limit.
  task pair_stream(int port, int unsigned reads_pct, int unsigned reads, int unsigned writes,
                   logic [AXI_ADDR_W-1:0] skip_base = '0, int unsigned skip_bytes = 0,
                   int beats = 2, logic [AXI_ADDR_W-1:0] clear_bits = '0);
    pair_read_pct[port] = reads_pct;
    env.master[port].max_reads = reads;
    env.master[port].max_writes = writes;
    fork
      begin
        streams_running++;
        while (!stop_streams) begin
          while (env.master[port].aw_queue.size() + env.master[port].ar_queue.size() < 2 &&
                 !stop_streams) begin
            fy_axi_txn txn;
            txn = new();
            txn.write = ($urandom % 100 >= pair_read_pct[port]);
            txn.id = AXI_ID_W'($urandom % 16);
            txn.len = AXI_LEN_W'(beats - 1);
            do txn.addr = 32'($urandom) & ~(32'(32 * beats) - 1) & ~clear_bits;
            while (txn.addr - skip_base < skip_bytes);
            if (txn.write) txn.fill_payload(0);
            env.master[port].submit(txn);
          end
          @(negedge env.axi_vif[port].aclk);
        end
        streams_running--;
      end
    join_none
  endtask

  task end_streams();
    stop_streams = 1;
    wait (streams_running == 0);
    env.wait_all_idle();
    stop_streams = 0;
  endtask

  // Figures and targets
  function void figure(string name, string text);
    $display("%0t FIGURE %s: %s", $time, name, text);
  endfunction

  function void expect_at_least(string name, string what, real value, real target);
    if (value < target) begin
      fy_tb_log::error(name, $sformatf("%s %0.4f below the target %0.4f", what, value, target));
    end
  endfunction
endclass

// SEQUENTIAL READ UTILIZATION
// Each port reads its own 64 KB buffer, one row of every bank of both
// channels, in 2 KB bursts. The buffers start 16 KB apart, so the ports move
// through the banks a quarter turn apart.
class fy_test_perf_seq extends fy_test_perf;
  longint warmup = 4000;
  longint window = 24000;
  real target = 0.90;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 10000;
  endfunction

  virtual task body();
    longint from_cycle;
    longint to_cycle;
    int unsigned refreshes;
    real util[NUM_CHANNELS];
    env.bringup();
    start_monitor();
    ensure_sp0();
    for (int port = 0; port < env.num_ports; port++) env.fill({16'(16'h0100 + port), 16'h0}, 65536);
    saturate_ports();
    for (int port = 0; port < env.num_ports; port++) begin
      stream(port, {16'(16'h0100 + port), 16'h0}, 65536, 32'(port) * 16384, 0, MAX_READS + 8);
    end
    wait_cycles(warmup);
    from_cycle = mon.cycle();
    refreshes  = env.device[0].n_ref + env.device[1].n_ref;
    wait_cycles(window);
    to_cycle = mon.cycle();
    refreshes = env.device[0].n_ref + env.device[1].n_ref - refreshes;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) util[ch] = env.device[ch].utilization(from_cycle, to_cycle);
    figure("perf-seq", $sformatf(
           "SP0 sequential 2 KB reads, utilization channel 0 %0.4f, channel 1 %0.4f over cycles %0d to %0d, %0d refreshes in the window (target %0.2f per channel)",
           util[0], util[1], from_cycle, to_cycle, refreshes, target));
    if (refreshes == 0) fy_tb_log::error("perf-seq", "no refresh in the window");
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_at_least("perf-seq", $sformatf("channel %0d utilization", ch), util[ch], target);
    end
    end_streams();
  endtask
endclass

// RANDOM 64-BYTE UTILIZATION
// Aligned two-beat bursts at random addresses of the whole space, one write
// in three. A sample of the written blocks is read back at the end.
class fy_test_perf_rand extends fy_test_perf;
  longint warmup = 4000;
  longint window = 20000;
  real target = 0.60;
  logic [AXI_ADDR_W-1:0] written[$];

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 5000;
  endfunction

  task random_stream(int port, int depth);
    fork
      begin
        streams_running++;
        while (!stop_streams) begin
          while (env.master[port].pending() < depth && !stop_streams) begin
            fy_axi_txn txn;
            txn = new();
            txn.write = ($urandom % 3 == 0);
            txn.id = AXI_ID_W'($urandom % 16);
            txn.addr = {$urandom} & ~32'h3F;
            txn.len = 1;
            if (txn.write) begin
              txn.fill_payload(0);
              if (written.size() < 4096) written.push_back(txn.addr);
            end
            env.master[port].submit(txn);
          end
          @(negedge env.axi_vif[port].aclk);
        end
        streams_running--;
      end
    join_none
  endtask

  virtual task body();
    longint from_cycle;
    longint to_cycle;
    real util[NUM_CHANNELS];
    fy_axi_txn txn;
    env.bringup();
    start_monitor();
    ensure_sp0();
    saturate_ports();
    for (int port = 0; port < env.num_ports; port++) random_stream(port, MAX_READS + MAX_WRITES);
    wait_cycles(warmup);
    from_cycle = mon.cycle();
    wait_cycles(window);
    to_cycle = mon.cycle();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) util[ch] = env.device[ch].utilization(from_cycle, to_cycle);
    figure("perf-rand", $sformatf(
           "SP0 random 64 B, 2:1 read/write, utilization channel 0 %0.4f, channel 1 %0.4f over cycles %0d to %0d (target %0.2f per channel)",
           util[0], util[1], from_cycle, to_cycle, target));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_at_least("perf-rand", $sformatf("channel %0d utilization", ch), util[ch], target);
    end
    end_streams();

    // Read back every 16th written block
    for (int k = 0; k < written.size(); k += 16) begin
      txn = new();
      txn.write = 0;
      txn.id = 6'h20;
      txn.addr = written[k];
      txn.len = 1;
      env.master[k % env.num_ports].submit(txn);
    end
    env.wait_all_idle();
  endtask
endclass

// PORT ISOLATION
// Every port works on channel 0 only, in 256-byte bursts, so port 3 and the
// aggressors contend for the admissions of one channel. Ports 0 to 2 stream
// reads and writes with QOS_RATE 1/16 token per cycle, so they stay over
// budget, weight 8 and a starvation bound of 65535. Port 3 streams reads with
// QOS_RATE 0x0040 and weight 1, so it gets its share only through the budget
// precedence. Every admitted 32-byte request becomes exactly one column
// command, so port 3's admissions are counted as the column commands on its
// rows.
class fy_test_isolation extends fy_test_perf;
  longint warmup = 5000;
  longint window = 10000;
  int windows = 4;
  real share = 0.25;  // QOS_RATE 0x0040
  real floor_fraction = 0.95;
  int unsigned victim_row = 16'h0300;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 5000;
  endfunction

  // Sequential 256-byte bursts over the channel-0 half of a 64 KB buffer.
  task channel0_stream(int port, logic [AXI_ADDR_W-1:0] base, int unsigned offset, int depth,
                       int unsigned write_pct);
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
            txn.addr = base + offset;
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

  virtual task body();
    longint from_cycle;
    int unsigned counts[$];
    int unsigned lowest;
    longint columns;
    string text;
    env.bringup();
    start_monitor();
    ensure_sp0();
    env.fill({16'(victim_row), 16'h0}, 65536);
    for (int port = 0; port < 3; port++) begin
      set_port_reg(port, REG_QOS_RATE, 32'h0010);
      set_port_reg(port, REG_QOS_WEIGHT, {18'h0, 6'd16, 8'd8});
      set_port_reg(port, REG_STARVE_BOUND, 32'hFFFF);
    end
    set_port_reg(3, REG_QOS_RATE, 32'h0040);
    set_port_reg(3, REG_QOS_WEIGHT, {18'h0, 6'd16, 8'd1});
    mon.tag_row_low  = victim_row;
    mon.tag_row_high = victim_row;
    saturate_ports();
    for (int port = 0; port < 3; port++) begin
      channel0_stream(port, {16'(16'h0200 + port), 16'h0}, 32'(port) * 16384, 48, 33);
    end
    channel0_stream(3, {16'(victim_row), 16'h0}, 32'h0C000, MAX_READS + 8, 0);
    wait_cycles(warmup);
    from_cycle = mon.cycle();
    wait_cycles(window * windows);
    lowest = '1;
    text = "";
    for (int w = 0; w < windows; w++) begin
      counts.push_back(mon.count_tagged(from_cycle + w * window, from_cycle + (w + 1) * window));
      text = {text, $sformatf(" %0d", counts[w])};
      if (counts[w] < lowest) lowest = counts[w];
    end
    columns = env.device[0].count_col_before(from_cycle + windows * window) -
        env.device[0].count_col_before(from_cycle);
    figure("isolation", $sformatf(
           "port 3 admissions (column commands on its rows, channel 0) per %0d-cycle window:%s, lowest %0.4f of its share %0.0f (target %0.2f), ports 0 to 2 admitted %0.3f per cycle each against QOS_RATE 0.0625",
           window, text, real'(lowest) / (share * real'(window)), share * real'(window),
           floor_fraction, real'(columns - longint'(mon.count_tagged(from_cycle, from_cycle +
           windows * window))) / 3.0 / real'(windows * window)));
    expect_at_least("isolation", "lowest window share of port 3",
                    real'(lowest) / (share * real'(window)), floor_fraction);
    end_streams();
  endtask
endclass

// LONE READ AMONG WRITE STREAMS
// Ports 0 to 2 stream 2 KB writes. Port 3 sends one 32-byte read at a time
// into the same banks. Watermarks and deadlines stay at their reset values.
//
// Bound in controller cycles at SP0, from AR handshake to R handshake:
//   32 to cross into the controller and reach admission (not specified,
//      assumed),
//   2 x (STARVE_BOUND + 3) for admission, since a request is admitted within
//      STARVE_BOUND + 3 cycles with queue space and the write stream frees a
//      queue entry at least every tCCD_L cycles (assumed),
//   QUEUE_WAIT until the read is urgent, then ahead of row hits and
//      watermarks,
//   tWR + tRP + tRCD + tWTR for the bank the writes hold open,
//   tRFCab for one refresh in the way,
//   8 PHY read latency and 32 for the return crossing (assumed).
class fy_test_lone_read extends fy_test_perf;
  int unsigned reads_per_case = 8;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 16;
  endfunction

  static function logic [AXI_ADDR_W-1:0] lone_addr(int k);
    return {16'(16'h0500 + k), 2'(k), 5'(k), 1'(k), 2'(k >> 1), 1'b0, 5'h0};
  endfunction

  function int unsigned bound(int unsigned queue_wait);
    timing_t t;
    t = env.dev_cfg.timing[0];
    return 32 + 2 * (256 + 3) + queue_wait + int'(t.t_wr) + int'(t.t_rp) + int'(t.t_rcd) +
        int'(t.t_wtr) + int'(t.t_rfcab) + 8 + 32;
  endfunction

  task one_case(int unsigned queue_wait);
    fy_axi_txn txn;
    real latency;
    real worst;
    real sum;
    int unsigned limit;
    env.reg_write(REG_URGENCY, {16'(queue_wait), 8'h0, 8'd4});
    limit = bound(queue_wait);
    for (int port = 0; port < 3; port++) begin
      stream(port, {16'(16'h0400 + port), 16'h0}, 65536, 32'(port) * 16384, 1, 24);
    end
    wait_cycles(3000);
    worst = 0;
    sum = 0;
    for (int k = 0; k < reads_per_case; k++) begin
      wait_cycles(fy_urand_range(200, 1500));
      // Same banks as the writers, other rows
      env.read_block(3, lone_addr(k), txn, 6'h3);
      latency = real'(txn.t_done - txn.t_addr) / 1000.0 / CclkPeriodNs[0];
      sum += latency;
      if (latency > worst) worst = latency;
    end
    figure("lone-read", $sformatf(
           "QUEUE_WAIT %0d: port 3 read latency worst %0.1f, mean %0.1f cycles over %0d reads (bound %0d)",
           queue_wait, worst, sum / reads_per_case, reads_per_case, limit));
    if (worst > real'(limit)) begin
      fy_tb_log::error("lone-read", $sformatf(
                       "QUEUE_WAIT %0d: read latency %0.1f cycles above the bound %0d", queue_wait,
                       worst, limit));
    end
    end_streams();
  endtask

  virtual task body();
    env.bringup();
    start_monitor();
    ensure_sp0();
    for (int k = 0; k < reads_per_case; k++) env.write_block(k % 3, lone_addr(k), fy_random_data());
    saturate_ports();
    one_case(1024);
    one_case(64);
  endtask
endclass

// CONTROLLER RESET INSIDE A WRITE BURST
// Port 0 sends AW and 6 of 16 W beats, the controller is reset, the other 10
// beats follow, and then a write of new data to the same blocks. The cut
// burst ends in SLVERR and the following write must read back exactly.
class fy_test_reset_wbeats extends fy_test_perf;
  int unsigned beats_before = 6;
  bit release_w;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 32;
  endfunction

  // Lets W beats of port 0 out until limit have been handshaken or driven.
  task hold_w_at(fy_axi_txn txn, int limit);
    while (!release_w) begin
      @(negedge env.axi_vif[0].aclk);
      #1;
      if (txn.w_sent + (env.axi_vif[0].wvalid === 1'b1 ? 1 : 0) >= limit)
        env.master[0].w_gap_pct = 100;
      else env.master[0].w_gap_pct = 0;
    end
    env.master[0].w_gap_pct = 0;
  endtask

  task one_round(int round, bit resume_after_init);
    fy_axi_txn cut;
    fy_axi_txn following;
    fy_axi_txn check;
    logic [AXI_ADDR_W-1:0] addr;
    addr = {16'(16'h0600 + round), 16'h0200};
    release_w = 0;
    env.master[0].w_gap_pct = 100;

    cut = new();
    cut.write = 1;
    cut.id = 6'h11;
    cut.addr = addr;
    cut.len = 15;
    cut.fill_payload(0);
    env.master[0].submit(cut);
    fork
      hold_w_at(cut, beats_before);
    join_none
    while (!(cut.addr_done && cut.w_sent == beats_before)) @(negedge env.axi_vif[0].aclk);
    repeat (20) @(negedge env.axi_vif[0].aclk);
    if (cut.w_sent != beats_before) begin
      fy_tb_log::error("reset-wbeats", $sformatf("%0d W beats sent before the reset", cut.w_sent));
    end

    env.ctrl_reset_assert();
    #300ns;
    env.rst_vif.cresetn = 1'b1;
    following = new();
    following.write = 1;
    following.id = 6'h12;
    following.addr = addr;
    following.len = 15;
    following.fill_payload(0);
    env.master[0].submit(following);
    if (resume_after_init) env.wait_init_done();
    release_w = 1;
    env.master[0].wait_done(cut);
    env.master[0].wait_done(following);
    if (cut.bresp != RESP_SLVERR) begin
      fy_tb_log::error("reset-wbeats", $sformatf("cut burst BRESP %0d, expected SLVERR", cut.bresp));
    end
    if (following.bresp != RESP_OKAY) begin
      fy_tb_log::error("reset-wbeats", $sformatf(
                       "following write BRESP %0d, expected OKAY", following.bresp));
    end

    check = new();
    check.write = 0;
    check.id = 6'h13;
    check.addr = addr;
    check.len = 15;
    env.master[1].submit(check);
    env.master[1].wait_done(check);
    for (int beat = 0; beat < 16; beat++) begin
      if (check.rresp[beat] != RESP_OKAY || check.rdata[beat] !== following.wdata[beat]) begin
        fy_tb_log::error("reset-wbeats", $sformatf(
                         "round %0d beat %0d: RRESP %0d, data %s", round, beat, check.rresp[beat],
                         check.rdata[beat] === cut.wdata[beat] ? "of the cut burst" :
                         "not the following write"));
      end
    end
    figure("reset-wbeats", $sformatf(
           "round %0d (rest of the beats %s initialization): cut BRESP %0d, following BRESP %0d",
           round, resume_after_init ? "after" : "during", cut.bresp, following.bresp));
  endtask

  virtual task body();
    env.bringup();
    one_round(0, 0);
    one_round(1, 1);
  endtask
endclass

// TEST SELECTION
function automatic fy_test fy_make_perf_test(string name, fy_tb_env env);
  fy_test_perf_seq perf_seq;
  fy_test_perf_rand perf_rand;
  fy_test_isolation isolation;
  fy_test_lone_read lone_read;
  fy_test_reset_wbeats reset_wbeats;
  case (name)
    "perf-seq": begin
      perf_seq = new(env);
      return perf_seq;
    end
    "perf-rand": begin
      perf_rand = new(env);
      return perf_rand;
    end
    "isolation": begin
      isolation = new(env);
      return isolation;
    end
    "lone-read": begin
      lone_read = new(env);
      return lone_read;
    end
    "reset-wbeats": begin
      reset_wbeats = new(env);
      return reset_wbeats;
    end
    default: return fy_make_switch_test(name, env);
  endcase
endfunction
