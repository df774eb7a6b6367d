// FRAME OF THE FEATURE TESTS
// The register names live in the class so that they never clash with names
// other test files add to the package.
class fy_test_feature extends fy_test_perf;
  localparam logic [11:0] REG_INT_STATUS = 12'h00C;
  localparam logic [11:0] REG_INT_ENABLE = 12'h010;
  localparam logic [11:0] REG_ERR_WINDOW = 12'h024;
  localparam logic [11:0] REG_ERR_THRESH = 12'h028;
  localparam logic [11:0] REG_PD_IDLE = 12'h02C;
  localparam logic [11:0] REG_SR_IDLE = 12'h030;
  localparam logic [11:0] REG_ERR_COUNT = 12'h038;
  localparam logic [11:0] REG_COUNTER_CTRL = 12'h040;
  localparam logic [11:0] REG_ERR_TOTAL0 = 12'h044;
  localparam logic [11:0] REG_ERR_TOTAL1 = 12'h048;
  localparam logic [11:0] REG_RD_BYTES_LO = 12'h020;  // per port, from REG_PORT_BASE
  localparam logic [11:0] REG_LAT_MAX = 12'h034;

  localparam logic [31:0] CTRL_AUTO_STEP_DOWN = 32'h08;
  localparam logic [31:0] STATUS_SELF_REFRESH = 32'h10;
  localparam logic [31:0] STATUS_ERR_AT_FLOOR = 32'h100;
  localparam logic [31:0] INT_SWITCH_DONE = 32'h1;
  localparam logic [31:0] INT_STEP_DOWN = 32'h2;
  localparam logic [31:0] INT_INIT_DONE = 32'h4;
  localparam logic [31:0] INT_CMD_REFUSED = 32'h8;
  localparam logic [31:0] CMD_SR_ENTER = 32'h2;
  localparam logic [31:0] CMD_SR_EXIT = 32'h3;
  localparam logic [31:0] COUNTER_SNAPSHOT = 32'h1;
  localparam logic [31:0] COUNTER_CLEAR = 32'h2;
  localparam logic [31:0] COUNTER_BUSY = 32'h8000_0000;

  // POWER STATE BOOKKEEPING
  // Filled per channel from the device model after every controller edge.
  int unsigned pd_idle;  // programmed values the entry gaps are checked against
  int unsigned sr_idle;
  longint last_column[NUM_CHANNELS];
  bit after_pdx[NUM_CHANNELS];
  int unsigned exits_for_refresh[NUM_CHANNELS];
  int unsigned exits_for_request[NUM_CHANNELS];
  int unsigned exits_other[NUM_CHANNELS];
  longint pde_gap_min[NUM_CHANNELS];
  longint pde_gap_max[NUM_CHANNELS];
  longint sre_gap_min[NUM_CHANNELS];

  // CLOCK STOPS
  int unsigned clock_stops;
  int unsigned clock_wakes;
  int unsigned sr_status_seen;  // STATUS reads with SELF_REFRESH set while entering

  function new(fy_tb_env env);
    super.new(env);
    pd_idle = 0;
    sr_idle = 0;
    clock_stops = 0;
    clock_wakes = 0;
    sr_status_seen = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      last_column[ch] = 0;
      after_pdx[ch] = 0;
      exits_for_refresh[ch] = 0;
      exits_for_request[ch] = 0;
      exits_other[ch] = 0;
      pde_gap_min[ch] = -1;
      pde_gap_max[ch] = -1;
      sre_gap_min[ch] = -1;
    end
  endfunction

  function logic [11:0] port_reg(int port, logic [11:0] offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * 12'(port) + offset;
  endfunction

  task start_power_watch();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      automatic int c = ch;
      fork
        forever begin
          @(env.device[c].edge_done);
          power_edge(c);
        end
      join_none
    end
    fork
      forever begin
        @(negedge env.clk_vif.running);
        clock_stops++;
      end
      forever begin
        @(posedge env.clk_vif.running);
        clock_wakes++;
      end
    join_none
  endtask

  // Entry gaps count from the last RD or WR, because a channel with a
  // request left is never idle. A PDX is put down to the first command that
  // follows it.
  function void power_edge(int ch);
    fy_device dev;
    longint c;
    longint gap;
    bit refresh;
    bit request;
    bit column;
    dev = env.device[ch];
    c = dev.cycle;
    column = dev.last_rd == c || dev.last_wr == c;
    refresh = dev.last_refpb == c || dev.last_refab == c || dev.last_preab == c;
    request = column || dev.last_act == c || dev.last_pre == c;

    if (dev.last_pde == c) begin
      gap = c - last_column[ch];
      if (pd_idle != 0 && gap < longint'(pd_idle)) begin
        fy_tb_log::error("power", $sformatf(
                         "channel %0d PDE %0d cycles after its last column command, PD_IDLE %0d",
                         ch,
                         gap,
                         pd_idle
                         ));
      end
      if (pde_gap_min[ch] < 0 || gap < pde_gap_min[ch]) pde_gap_min[ch] = gap;
      if (gap > pde_gap_max[ch]) pde_gap_max[ch] = gap;
    end
    if (dev.last_sre == c && sr_idle != 0) begin
      gap = c - last_column[ch];
      if (gap < longint'(sr_idle)) begin
        fy_tb_log::error("power", $sformatf(
                         "channel %0d SRE %0d cycles after its last column command, SR_IDLE %0d",
                         ch,
                         gap,
                         sr_idle
                         ));
      end
      if (sre_gap_min[ch] < 0 || gap < sre_gap_min[ch]) sre_gap_min[ch] = gap;
    end

    if (after_pdx[ch] && dev.last_pdx != c) begin
      if (refresh) begin
        exits_for_refresh[ch]++;
        after_pdx[ch] = 0;
      end else if (request) begin
        exits_for_request[ch]++;
        after_pdx[ch] = 0;
      end else if (dev.last_mrw == c || dev.last_sre == c || dev.last_pde == c) begin
        exits_other[ch]++;
        after_pdx[ch] = 0;
      end
    end
    if (dev.last_pdx == c) after_pdx[ch] = 1;

    if (column) last_column[ch] = c;
  endfunction

  // Waits until both channels are in or out of self-refresh and cclk is
  // stopped or running, for up to limit.
  task wait_power_state(bit self_refresh, bit clock_stopped, time limit, output bit reached);
    logic [31:0] status;
    time started;
    started = $time;
    reached = 0;
    while ($time - started < limit) begin
      reached = 1;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (self_refresh && !env.device[ch].self_refresh) reached = 0;
        if (!self_refresh && env.device[ch].self_refresh) reached = 0;
      end
      if (clock_stopped && env.clk_vif.running !== 1'b0) reached = 0;
      if (!clock_stopped && env.clk_vif.running !== 1'b1) reached = 0;
      if (reached) return;
      if (self_refresh) begin
        env.reg_read(REG_STATUS, status);
        if ((status & STATUS_SELF_REFRESH) != 0) sr_status_seen++;
      end else begin
        #20ns;
      end
    end
  endtask

  task clear_int(logic [31:0] bits);
    env.reg_write(REG_INT_STATUS, bits);
  endtask

  // One read on channel ch whose first RD fails at the PHY. The retry passes,
  // so the beat must return its data.
  task error_read(int ch, int index, logic [AXI_ADDR_W-1:0] addr);
    fy_axi_txn txn;
    env.phy[ch].inject_error(1);
    env.read_block(index % env.num_ports, addr, txn, 6'(index % 8));
    if (txn.rresp[0] != RESP_OKAY) begin
      fy_tb_log::error("errors", $sformatf(
                       "read with one PHY error on channel %0d returned RRESP %0d", ch, txn.rresp[0]
                       ));
    end
  endtask
endclass

// POWER-DOWN
// Power-down after PD_IDLE cycles without a request, left for a request or a
// refresh. A long idle stretch spans several refresh limits while the device
// model checks every refresh deadline and tCKE and tXP.
class fy_test_powerdown extends fy_test_feature;
  logic [AXI_ADDR_W-1:0] blocks[$];

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 32;
  endfunction

  virtual task body();
    fy_axi_txn txn;
    logic [31:0] value;
    logic [1:0] status_seen;
    int unsigned pde_before[NUM_CHANNELS];
    int unsigned pdx_before[NUM_CHANNELS];
    int unsigned ref_before[NUM_CHANNELS];
    int unsigned refresh_exits_before[NUM_CHANNELS];
    int unsigned woken;
    int ch;
    env.bringup();
    start_power_watch();

    for (int k = 0; k < 16; k++) begin
      blocks.push_back(block_addr(k % 2, k, 12));
      env.write_block(env.writer(k % env.num_ports), blocks[k], fy_random_data(), 6'(k));
    end

    // No power-down while PD_IDLE is zero
    env.reg_read(REG_PD_IDLE, value);
    if (value != 0) fy_tb_log::error("powerdown", $sformatf("PD_IDLE resets to %0d", value));
    for (ch = 0; ch < NUM_CHANNELS; ch++) pde_before[ch] = env.device[ch].n_pde;
    #10us;
    for (ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (env.device[ch].n_pde != pde_before[ch]) begin
        fy_tb_log::error("powerdown", $sformatf(
                         "channel %0d entered power-down with PD_IDLE zero", ch));
      end
    end

    // Entry after the idle time
    pd_idle = 48;
    env.reg_write(REG_PD_IDLE, pd_idle);
    #5us;
    for (ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (env.device[ch].n_pde == pde_before[ch]) begin
        fy_tb_log::error("powerdown", $sformatf("channel %0d did not enter power-down", ch));
      end
    end
    status_seen = 0;
    for (int k = 0; k < 40 && status_seen != 2'b11; k++) begin
      env.reg_read(REG_STATUS, value);
      status_seen |= value[6:5];
      #100ns;
    end
    if (status_seen != 2'b11) begin
      fy_tb_log::error(
          "powerdown", $sformatf(
          "STATUS.POWER_DOWN showed only %02b while both channels were idle", status_seen));
    end

    // Wake for a request. Each read is offered while its channel is in
    // power-down, and a write to a fresh block follows it.
    woken = 0;
    for (int k = 0; k < 8; k++) begin
      ch = k % 2;
      for (int wait_ns = 0; wait_ns < 10000 && !env.device[ch].power_down; wait_ns += 10) #10ns;
      if (!env.device[ch].power_down) begin
        fy_tb_log::error("powerdown", $sformatf(
                         "channel %0d not in power-down before read %0d", ch, k));
        continue;
      end
      woken++;
      env.read_block(k % env.num_ports, blocks[k], txn, 6'h10);
      for (int wait_ns = 0; wait_ns < 10000 && !env.device[ch].power_down; wait_ns += 10) #10ns;
      env.write_block(env.writer((k + 1) % env.num_ports), block_addr(ch, 32 + k, 13),
                      fy_random_data(), 6'h11);
      env.read_block((k + 2) % env.num_ports, block_addr(ch, 32 + k, 13), txn, 6'h12);
    end
    for (ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (exits_for_request[ch] == 0) begin
        fy_tb_log::error("powerdown", $sformatf(
                         "channel %0d never left power-down for a request", ch));
      end
    end

    // Long idle stretch over several refresh limits
    for (ch = 0; ch < NUM_CHANNELS; ch++) begin
      pde_before[ch] = env.device[ch].n_pde;
      pdx_before[ch] = env.device[ch].n_pdx;
      ref_before[ch] = env.device[ch].n_ref;
      refresh_exits_before[ch] = exits_for_refresh[ch];
    end
    #60us;
    for (ch = 0; ch < NUM_CHANNELS; ch++) begin
      figure("powerdown", $sformatf(
             "channel %0d idle 60 us: PDE %0d, PDX %0d, refreshes %0d, exits for refresh %0d",
             ch,
             env.device[ch].n_pde - pde_before[ch],
             env.device[ch].n_pdx - pdx_before[ch],
             env.device[ch].n_ref - ref_before[ch],
             exits_for_refresh[ch] - refresh_exits_before[ch]
             ));
      if (exits_for_refresh[ch] == refresh_exits_before[ch]) begin
        fy_tb_log::error("powerdown", $sformatf(
                         "channel %0d never left power-down for a refresh in 60 us idle", ch));
      end
      if (env.device[ch].n_pde - pde_before[ch] < 2) begin
        fy_tb_log::error("powerdown", $sformatf(
                         "channel %0d did not return to power-down after a refresh", ch));
      end
    end

    // Totals
    for (ch = 0; ch < NUM_CHANNELS; ch++) begin
      figure("powerdown", $sformatf(
             "channel %0d: PDE %0d, PDX %0d (for a request %0d, for a refresh %0d, other %0d), gap from the last column command to PDE %0d to %0d cycles (PD_IDLE %0d)",
             ch,
             env.device[ch].n_pde,
             env.device[ch].n_pdx,
             exits_for_request[ch],
             exits_for_refresh[ch],
             exits_other[ch],
             pde_gap_min[ch],
             pde_gap_max[ch],
             pd_idle
             ));
    end
    figure("powerdown", $sformatf("%0d reads offered with their channel in power-down", woken));
    if (woken < 8)
      fy_tb_log::error("powerdown", $sformatf("only %0d of 8 wake cases reached", woken));

    // Read back with power-down off
    env.reg_write(REG_PD_IDLE, 0);
    pd_idle = 0;
    foreach (blocks[k]) env.read_block((k + 1) % env.num_ports, blocks[k], txn, 6'h13);
  endtask
endclass

// SELF-REFRESH
// Entry by command with wakes from an APB write and the exit command, then
// entry after SR_IDLE with wakes from port traffic. cclk must stop in each
// self-refresh and stay stopped until something wakes it.
class fy_test_selfrefresh extends fy_test_feature;
  logic [AXI_ADDR_W-1:0] blocks[$];

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 30;
  endfunction

  task check_entry(string how, int unsigned sre_before[NUM_CHANNELS], int unsigned stops_before);
    logic [31:0] value;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (env.device[ch].n_sre != sre_before[ch] + 1) begin
        fy_tb_log::error(
            "selfrefresh", $sformatf(
            "%s: %0d SRE on channel %0d, expected 1", how, env.device[ch].n_sre - sre_before[ch], ch
            ));
      end
    end
    if (clock_stops == stops_before) fy_tb_log::error("selfrefresh", {how, ": cclk did not stop"});
    env.reg_read(REG_STATUS, value);
    if ((value & STATUS_SELF_REFRESH) == 0) begin
      fy_tb_log::error("selfrefresh", $sformatf(
                       "%s: STATUS.SELF_REFRESH clear, STATUS %08h", how, value));
    end
  endtask

  task readback(int shift);
    fy_axi_txn txn;
    foreach (blocks[k]) env.read_block((k + shift) % env.num_ports, blocks[k], txn, 6'h14);
  endtask

  virtual task body();
    fy_axi_txn txn;
    logic [31:0] value;
    logic [AXI_ADDR_W-1:0] fresh;
    int unsigned sre_before[NUM_CHANNELS];
    int unsigned srx_before[NUM_CHANNELS];
    int unsigned stops_before;
    int unsigned wakes_before;
    int unsigned apb_wakes;
    int unsigned traffic_wakes;
    longint cycle_at_stop;
    bit reached;
    int port;

    env.bringup();
    start_power_watch();
    for (int k = 0; k < 8; k++) begin
      blocks.push_back(block_addr(k % 2, k, 14));
      env.write_block(env.writer(k % env.num_ports), blocks[k], fy_random_data(), 6'(k));
    end
    apb_wakes = 0;
    traffic_wakes = 0;

    // Entry by command twice. The first stay is ended by the exit command
    // alone, the second by a configuration write and then the exit command.
    for (int stay = 0; stay < 2; stay++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) sre_before[ch] = env.device[ch].n_sre;
      stops_before = clock_stops;
      env.reg_write(REG_CMD, CMD_SR_ENTER);
      wait_power_state(1, 1, 20us, reached);
      if (!reached) begin
        fy_tb_log::error("selfrefresh",
                         "no self-refresh with cclk stopped 20 us after the entry command");
      end
      check_entry("entry command", sre_before, stops_before);

      // Nothing may wake the clock while the block is left alone.
      cycle_at_stop = env.device[0].cycle;
      #5us;
      if (env.device[0].cycle != cycle_at_stop) begin
        fy_tb_log::error("selfrefresh", $sformatf(
                         "cclk ran %0d cycles in self-refresh with no wake source",
                         env.device[0].cycle - cycle_at_stop
                         ));
      end

      wakes_before = clock_wakes;
      if (stay == 1) begin
        env.reg_write(REG_WATERMARK, WATERMARK_RESET);
        for (int wait_ns = 0; wait_ns < 2000 && clock_wakes == wakes_before; wait_ns += 10) #10ns;
        if (clock_wakes == wakes_before) begin
          fy_tb_log::error("selfrefresh",
                           "cclk not restarted within 2 us of an APB configuration write");
        end else begin
          apb_wakes++;
        end
        #2us;
      end

      for (int ch = 0; ch < NUM_CHANNELS; ch++) srx_before[ch] = env.device[ch].n_srx;
      env.reg_write(REG_CMD, CMD_SR_EXIT);
      wait_power_state(0, 0, 20us, reached);
      if (!reached)
        fy_tb_log::error("selfrefresh", "still in self-refresh 20 us after the exit command");
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (env.device[ch].n_srx != srx_before[ch] + 1) begin
          fy_tb_log::error("selfrefresh", $sformatf(
                           "exit command: %0d SRX on channel %0d, expected 1",
                           env.device[ch].n_srx - srx_before[ch],
                           ch
                           ));
        end
      end
      if (stay == 0 && clock_wakes > wakes_before) apb_wakes++;
      #1us;
      env.reg_read(REG_STATUS, value);
      if ((value & STATUS_SELF_REFRESH) != 0) begin
        fy_tb_log::error("selfrefresh", $sformatf(
                         "STATUS.SELF_REFRESH set after the exit, STATUS %08h", value));
      end
      readback(stay + 1);
    end

    // Entry after SR_IDLE, through power-down, and a wake by port traffic
    pd_idle = 32;
    sr_idle = 2000;
    env.reg_write(REG_PD_IDLE, pd_idle);
    env.reg_write(REG_SR_IDLE, sr_idle);
    for (int round = 0; round < 2 * env.num_ports; round++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        sre_before[ch] = env.device[ch].n_sre;
        srx_before[ch] = env.device[ch].n_srx;
      end
      stops_before = clock_stops;
      wait_power_state(1, 1, 40us, reached);
      if (!reached) begin
        fy_tb_log::error("selfrefresh", $sformatf(
                         "round %0d: no self-refresh with cclk stopped 40 us into idle", round));
      end
      check_entry("idle entry", sre_before, stops_before);

      // Round r wakes from port r, by a read in even rounds and a write in odd ones.
      port = round % env.num_ports;
      wakes_before = clock_wakes;
      fresh = block_addr(round % 2, 48 + round, 15);
      if (round % 2 == 0 || env.read_only[port]) begin
        env.read_block(port, blocks[round%blocks.size()], txn, 6'h15);
      end else begin
        env.write_block(port, fresh, fy_random_data(), 6'h16);
        blocks.push_back(fresh);
      end
      if (clock_wakes == wakes_before) begin
        fy_tb_log::error("selfrefresh", $sformatf(
                         "round %0d: port %0d traffic completed without a clock wake", round, port
                         ));
      end else begin
        traffic_wakes++;
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (env.device[ch].n_srx != srx_before[ch] + 1) begin
          fy_tb_log::error("selfrefresh", $sformatf(
                           "round %0d: %0d SRX on channel %0d, expected 1",
                           round,
                           env.device[ch].n_srx - srx_before[ch],
                           ch
                           ));
        end
      end
    end

    env.reg_write(REG_SR_IDLE, 0);
    env.reg_write(REG_PD_IDLE, 0);
    sr_idle = 0;
    pd_idle = 0;
    #2us;
    wait_power_state(0, 0, 20us, reached);
    readback(2);

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      figure("selfrefresh", $sformatf(
             "channel %0d: SRE %0d, SRX %0d, PDE %0d, PDX %0d, idle entry gap from the last column command %0d cycles (SR_IDLE 2000)",
             ch,
             env.device[ch].n_sre,
             env.device[ch].n_srx,
             env.device[ch].n_pde,
             env.device[ch].n_pdx,
             sre_gap_min[ch]
             ));
    end
    figure("selfrefresh", $sformatf(
           "cclk stops %0d (clock stop handshakes %0d), wakes %0d, from APB %0d of 2, from port traffic %0d of %0d, STATUS.SELF_REFRESH seen in %0d reads while entering",
           clock_stops,
           env.device[0].n_clock_stops,
           clock_wakes,
           apb_wakes,
           traffic_wakes,
           2 * env.num_ports,
           sr_status_seen
           ));
    if (apb_wakes < 2) fy_tb_log::error("selfrefresh", $sformatf("%0d of 2 APB wakes", apb_wakes));
    if (traffic_wakes < 2 * env.num_ports) begin
      fy_tb_log::error("selfrefresh", $sformatf(
                       "%0d of %0d port traffic wakes", traffic_wakes, 2 * env.num_ports));
    end
  endtask
endclass

// PORT COUNTERS
// Byte and latency counters of every port, read by snapshot during and after
// random traffic and compared with sums over the testbench's own bursts. A
// snapshot taken under traffic lands somewhere between the CMD write and the
// read that finds BUSY clear, so its values must lie between the sums at
// those two times. A snapshot of idle ports must match exactly.
//
// The testbench measures a read's latency as the number of port clock edges
// from its AR handshake to its last R handshake. Counting the first edge as
// well is an equally fair reading of the specification, so each read may
// count that figure or one more: LAT_SUM lies in [sum, sum + count] and
// LAT_MAX in [max, max + 1].
class fy_test_counters extends fy_test_feature;
  typedef struct {
    longint unsigned rd_bytes;
    longint unsigned wr_bytes;
    longint unsigned lat_sum;
    longint unsigned lat_max;
    longint unsigned lat_count;
  } counts_t;

  fy_axi_txn bursts[$];
  time period[MAX_PORTS];
  time epoch[MAX_PORTS];  // counters restart here (clear or port reset)
  bit in_reset[MAX_PORTS];
  logic [AXI_ADDR_W-1:0] pages[$];
  int unsigned snapshots;
  int unsigned busy_snapshots;  // taken with traffic on the ports

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 500;
    snapshots = 0;
    busy_snapshots = 0;
    foreach (epoch[p]) begin
      epoch[p] = 0;
      in_reset[p] = 0;
    end
  endfunction

  task measure_periods();
    time first;
    for (int port = 0; port < MAX_PORTS; port++) begin
      @(posedge env.axi_vif[port].aclk);
      first = $time;
      @(posedge env.axi_vif[port].aclk);
      period[port] = $time - first;
    end
  endtask

  function void send(int port, fy_axi_txn txn);
    bursts.push_back(txn);
    env.master[port].submit(txn);
  endfunction

  // Sums over handshakes after the port's epoch and before at, or up to and
  // including at when inclusive is set.
  function counts_t expected(int port, time at, bit inclusive);
    counts_t sums;
    longint unsigned latency;
    sums = '{0, 0, 0, 0, 0};
    foreach (bursts[k]) begin
      fy_axi_txn txn;
      txn = bursts[k];
      if (txn.port != port) continue;
      foreach (txn.t_beat[b]) begin
        if (txn.t_beat[b] <= epoch[port]) continue;
        if (inclusive ? txn.t_beat[b] > at : txn.t_beat[b] >= at) continue;
        if (txn.write) sums.wr_bytes += longint'(1) << txn.size;
        else sums.rd_bytes += longint'(1) << txn.size;
      end
      if (!txn.write && txn.done && !txn.aborted && txn.t_addr > epoch[port] &&
          (inclusive ? txn.t_done <= at : txn.t_done < at)) begin
        latency = longint'((txn.t_done - txn.t_addr + period[port] / 2) / period[port]);
        sums.lat_sum += latency;
        sums.lat_count++;
        if (latency > sums.lat_max) sums.lat_max = latency;
      end
    end
    return sums;
  endfunction

  task check_range(int port, string what, longint unsigned value, longint unsigned low,
                   longint unsigned high);
    if (value < low || value > high) begin
      fy_tb_log::error("counters", $sformatf(
                       "snapshot %0d port %0d %s %0d, expected %0d to %0d",
                       snapshots,
                       port,
                       what,
                       value,
                       low,
                       high
                       ));
    end
  endtask

  // One snapshot, checked for every port against the sums at the CMD write
  // and at the read that found BUSY clear.
  task snapshot(bit clear);
    logic [31:0] value;
    logic [31:0] regs[7];
    counts_t low;
    counts_t high;
    time t_low;
    time t_high;
    time started;
    bit busy_seen;
    t_low = $time;
    env.reg_write(REG_COUNTER_CTRL, COUNTER_SNAPSHOT | (clear ? COUNTER_CLEAR : 0));
    started = $time;
    do begin
      env.reg_read(REG_COUNTER_CTRL, value);
    end while ((value & COUNTER_BUSY) != 0 && $time - started < 20us);
    if ((value & COUNTER_BUSY) != 0) begin
      fy_tb_log::error("counters", "COUNTER_CTRL.BUSY still set 20 us after a snapshot");
    end
    if ((value & COUNTER_SNAPSHOT) != 0)
      fy_tb_log::error("counters", "COUNTER_CTRL.SNAPSHOT reads 1");
    #20ns;
    t_high = $time;
    snapshots++;

    for (int port = 0; port < MAX_PORTS; port++) begin
      for (int k = 0; k < 7; k++)
      env.reg_read(port_reg(port, REG_RD_BYTES_LO + 12'(4 * k)), regs[k]);
      if (port >= env.num_ports || in_reset[port]) begin
        foreach (regs[k]) begin
          if (regs[k] != 0) begin
            fy_tb_log::error("counters", $sformatf(
                             "snapshot %0d port %0d %s: register +%02h reads %08h, expected zero",
                             snapshots,
                             port,
                             port >= env.num_ports ? "absent" : "in reset",
                             8'h20 + 8'(4 * k),
                             regs[k]
                             ));
          end
        end
        continue;
      end
      low  = expected(port, t_low, 0);
      high = expected(port, t_high, 1);
      check_range(port, "RD_BYTES", {regs[1], regs[0]}, low.rd_bytes, high.rd_bytes);
      check_range(port, "WR_BYTES", {regs[3], regs[2]}, low.wr_bytes, high.wr_bytes);
      check_range(port, "LAT_COUNT", 64'(regs[6]), low.lat_count, high.lat_count);
      check_range(port, "LAT_SUM", 64'(regs[4]), low.lat_sum, high.lat_sum + high.lat_count);
      check_range(port, "LAT_MAX", 64'(regs[5]), low.lat_max, high.lat_max + 1);
      if (regs[5][31:16] != 0) begin
        fy_tb_log::error("counters", $sformatf(
                         "port %0d LAT_MAX upper bits set: %08h", port, regs[5]));
      end
      fy_tb_log::info("counters", $sformatf(
                      "snapshot %0d port %0d: RD_BYTES %0d (%0d to %0d), WR_BYTES %0d (%0d to %0d), LAT_COUNT %0d (%0d to %0d), LAT_SUM %0d (%0d to %0d), LAT_MAX %0d (%0d to %0d)",
                      snapshots,
                      port,
                      {
                        regs[1], regs[0]
                      },
                      low.rd_bytes,
                      high.rd_bytes,
                      {
                        regs[3], regs[2]
                      },
                      low.wr_bytes,
                      high.wr_bytes,
                      regs[6],
                      low.lat_count,
                      high.lat_count,
                      regs[4],
                      low.lat_sum,
                      high.lat_sum + high.lat_count,
                      regs[5],
                      low.lat_max,
                      high.lat_max + 1
                      ));
    end
    if (clear) begin
      for (int port = 0; port < MAX_PORTS; port++) epoch[port] = t_high;
    end
  endtask

  task traffic(int unsigned per_port);
    int unsigned submitted[MAX_PORTS];
    bit more;
    foreach (submitted[p]) submitted[p] = 0;
    do begin
      more = 0;
      for (int port = 0; port < env.num_ports; port++) begin
        while (submitted[port] < per_port && env.master[port].pending() < 24) begin
          fy_axi_txn txn;
          bit write;
          write = ($urandom % 100 >= 55) && !env.read_only[port];
          txn   = fy_axi_txn::random_burst(port, write, pages[$urandom%pages.size()], 4096, 16, 1);
          send(port, txn);
          submitted[port]++;
        end
        if (submitted[port] < per_port) more = 1;
      end
      #100ns;
    end while (more);
  endtask

  virtual task body();
    fy_axi_txn txn;
    bit traffic_done;
    int last;
    for (int k = 0; k < 6; k++) pages.push_back({16'(k + 20), 2'(k), 2'(k), 12'h000});
    env.bringup();
    measure_periods();
    for (int port = 0; port < env.num_ports; port++) begin
      env.master[port].ar_gap_pct  = fy_urand_range(0, 50);
      env.master[port].aw_gap_pct  = fy_urand_range(0, 50);
      env.master[port].w_gap_pct   = fy_urand_range(0, 50);
      env.master[port].r_ready_pct = fy_urand_range(30, 100);
      env.master[port].b_ready_pct = fy_urand_range(30, 100);
    end

    // Nothing counted yet
    snapshot(0);

    // Pages written in full by the ports that read them
    foreach (pages[k]) begin
      for (int offset = 0; offset < 4096; offset += 1024) begin
        txn = new();
        txn.write = 1;
        txn.addr = pages[k] + offset;
        txn.len = 31;
        txn.fill_payload(0);
        send(env.writer((k + offset / 1024) % env.num_ports), txn);
      end
    end
    env.wait_all_idle();

    // Snapshots under random traffic
    traffic_done = 0;
    fork
      begin
        traffic(250);
        traffic_done = 1;
      end
    join_none
    while (!traffic_done) begin
      #(fy_urand_range(1000, 3000) * 1ns);
      if (env.busy()) busy_snapshots++;
      snapshot(0);
    end
    env.wait_all_idle();
    #1us;

    // Idle ports, exact, then cleared
    snapshot(0);
    snapshot(1);
    snapshot(0);
    traffic(60);
    env.wait_all_idle();
    #1us;
    snapshot(0);

    // A port in reset answers with zeros and starts again from zero.
    last = env.num_ports - 1;
    env.axi_vif[last].aresetn = 1'b0;
    in_reset[last] = 1;
    #200ns;
    snapshot(0);
    env.axi_vif[last].aresetn = 1'b1;
    in_reset[last] = 0;
    epoch[last] = $time;
    #200ns;
    traffic(40);
    env.wait_all_idle();
    #1us;
    snapshot(0);

    // An APB reset leaves the counters running.
    env.apb_vif.presetn = 1'b0;
    for (int port = 0; port < env.num_ports; port++) env.model.reset_regions(port, $time);
    #200ns;
    env.apb_vif.presetn = 1'b1;
    #100ns;
    env.set_ctrl(CTRL_REFRESH_EN | CTRL_INIT_EN | CTRL_ADMIT_EN);
    snapshot(0);

    figure("counters", $sformatf(
           "%0d snapshots, %0d of them with traffic outstanding, %0d bursts accounted",
           snapshots,
           busy_snapshots,
           bursts.size()
           ));
    if (busy_snapshots < 3) begin
      fy_tb_log::error("counters", $sformatf("only %0d snapshots under traffic", busy_snapshots));
    end
  endtask
endclass

// ERROR POLICY
// Read errors are injected one read at a time, each on the first RD of its
// read, so the retry passes and the PHY model's own count is the exact number
// of flags. ERR_COUNT and ERR_TOTAL are checked against it. Windows over the
// threshold are then counted with step-down off at SP0, step-down on from SP0
// to SP2, and step-down on at SP2, where only the status, the interrupt and
// ERR_AT_FLOOR remain.
//
// A STEP_DOWN event is counted when a poll every 2 us finds the status set,
// and the poll clears it. With errors in every window, a run over n windows
// may see n - 1 to n + 2 events, because the windows at both ends are partly
// covered.
class fy_test_errors extends fy_test_feature;
  logic [AXI_ADDR_W-1:0] blocks[NUM_CHANNELS][$];
  int unsigned reads_issued;
  int unsigned irq_rises;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 100;
    reads_issued = 0;
    irq_rises = 0;
  endfunction

  task inject(int ch);
    error_read(ch, reads_issued, blocks[ch][reads_issued%blocks[ch].size()]);
    reads_issued++;
  endtask

  task check_totals(string when);
    logic [31:0] value;
    env.reg_read(REG_ERR_TOTAL0, value);
    if (64'(value) != env.phy[0].n_errors) begin
      fy_tb_log::error("errors", $sformatf(
                       "%s: ERR_TOTAL0 %0d, PHY flagged %0d", when, value, env.phy[0].n_errors));
    end
    env.reg_read(REG_ERR_TOTAL1, value);
    if (64'(value) != env.phy[1].n_errors) begin
      fy_tb_log::error("errors", $sformatf(
                       "%s: ERR_TOTAL1 %0d, PHY flagged %0d", when, value, env.phy[1].n_errors));
    end
  endtask

  // Errors on channel 0 for the given number of windows, counting STEP_DOWN
  // events and irq rises. The set point must not change.
  task window_run(string label, int unsigned window, int unsigned thresh, int windows);
    logic [31:0] value;
    logic [31:0] status;
    int unsigned events;
    longint unsigned errors_before;
    int unsigned rises_before;
    int unsigned rate_changes;
    int sp_before;
    longint first_cycle;
    longint cycles;
    bit stop;
    current_sp(sp_before);
    rate_changes = env.device[0].n_rate_changes;
    env.reg_write(REG_ERR_WINDOW, window);
    env.reg_write(REG_ERR_THRESH, thresh);
    #(real'(window) * CclkPeriodNs[sp_before] * 1ns);
    clear_int(INT_STEP_DOWN);
    events = 0;
    rises_before = irq_rises;
    errors_before = env.phy[0].n_errors;
    first_cycle = env.device[0].cycle;
    stop = 0;
    fork
      begin
        while (env.device[0].cycle - first_cycle < longint'(windows) * longint'(window)) inject(0);
        stop = 1;
      end
      begin
        while (!stop) begin
          #2us;
          env.reg_read(REG_INT_STATUS, value);
          if ((value & INT_STEP_DOWN) != 0) begin
            events++;
            clear_int(INT_STEP_DOWN);
          end
        end
      end
    join
    cycles = env.device[0].cycle - first_cycle;
    #2us;
    env.reg_read(REG_INT_STATUS, value);
    if ((value & INT_STEP_DOWN) != 0) begin
      events++;
      clear_int(INT_STEP_DOWN);
    end
    #1us;

    figure("errors", $sformatf(
           "%s: %0d errors over %0d cycles (%0.1f per window of %0d, THRESH %0d), %0d STEP_DOWN events, %0d irq rises, expected %0d to %0d",
           label,
           env.phy[0].n_errors - errors_before,
           cycles,
           real'(env.phy[0].n_errors - errors_before) * real'(window) / real'(cycles),
           window,
           thresh,
           events,
           irq_rises - rises_before,
           windows - 1,
           windows + 2
           ));
    if (real'(env.phy[0].n_errors - errors_before) * real'(window) / real'(cycles) <
        2.0 * real'(thresh + 1)) begin
      fy_tb_log::error("errors", {label, ": too few errors per window to cross the threshold"});
    end
    if (events + 1 < windows || events > windows + 2) begin
      fy_tb_log::error("errors", $sformatf(
                       "%s: %0d STEP_DOWN events over %0d windows", label, events, windows));
    end
    if (irq_rises - rises_before != events) begin
      fy_tb_log::error(
          "errors", $sformatf(
          "%s: %0d irq rises for %0d STEP_DOWN events", label, irq_rises - rises_before, events));
    end
    env.reg_read(REG_STATUS, status);
    if (int'(status[1:0]) != sp_before || env.device[0].n_rate_changes != rate_changes) begin
      fy_tb_log::error("errors", $sformatf(
                       "%s: set point moved from SP%0d to SP%0d", label, sp_before, status[1:0]));
    end
  endtask

  // Step-down on: errors until STEP_DOWN is seen, then the switch must land
  // one set point lower and stay there while no error comes.
  task step_down(int unsigned window, int unsigned thresh);
    logic [31:0] value;
    logic [31:0] status;
    int from_sp;
    int unsigned injected;
    int unsigned rate_changes;
    time started;
    current_sp(from_sp);
    rate_changes = env.device[0].n_rate_changes;
    clear_int(INT_STEP_DOWN | INT_SWITCH_DONE);
    injected = 0;
    value = 0;
    while ((value & INT_STEP_DOWN) == 0 && injected < 200) begin
      inject(0);
      injected++;
      env.reg_read(REG_INT_STATUS, value);
    end
    started = $time;
    do begin
      #500ns;
      env.reg_read(REG_STATUS, status);
    end while ((int'(status[1:0]) == from_sp || (status & STATUS_SWITCH_BUSY) != 0) &&
               $time - started < 100us);
    figure("errors", $sformatf(
           "step-down from SP%0d: STEP_DOWN after %0d errors (THRESH %0d), STATUS %08h, cclk at SP%0d",
           from_sp,
           injected,
           thresh,
           status,
           env.clk_vif.cur_sp
           ));
    if ((value & INT_STEP_DOWN) == 0) begin
      fy_tb_log::error("errors", $sformatf(
                       "no STEP_DOWN at SP%0d after %0d errors", from_sp, injected));
    end
    if (injected < thresh + 1) begin
      fy_tb_log::error("errors", $sformatf(
                       "STEP_DOWN after %0d errors, THRESH %0d", injected, thresh));
    end
    if (int'(status[1:0]) != from_sp + 1 || env.clk_vif.cur_sp !== 2'(from_sp + 1)) begin
      fy_tb_log::error("errors", $sformatf(
                       "step-down from SP%0d landed at SP%0d, cclk at SP%0d",
                       from_sp,
                       status[1:0],
                       env.clk_vif.cur_sp
                       ));
    end
    if ((status & STATUS_ERR_AT_FLOOR) != 0) begin
      fy_tb_log::error("errors", $sformatf("ERR_AT_FLOOR set after a step-down from SP%0d", from_sp
                       ));
    end

    // Quiet windows
    clear_int(INT_STEP_DOWN);
    #(2.0 * real'(window) * CclkPeriodNs[from_sp+1] * 1ns);
    env.reg_read(REG_STATUS, status);
    env.reg_read(REG_INT_STATUS, value);
    if (int'(status[1:0]) != from_sp + 1 || env.device[0].n_rate_changes != rate_changes + 1) begin
      fy_tb_log::error("errors", $sformatf(
                       "after the step-down from SP%0d: STATUS %08h, %0d rate changes",
                       from_sp,
                       status,
                       env.device[0].n_rate_changes - rate_changes
                       ));
    end
    if ((value & INT_STEP_DOWN) != 0) begin
      fy_tb_log::error("errors", "STEP_DOWN raised again in windows without errors");
    end
  endtask

  virtual task body();
    logic [31:0] value;
    logic [31:0] status;

    env.bringup();
    fork
      forever begin
        @(posedge env.apb_vif.irq);
        irq_rises++;
      end
    join_none
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int k = 0; k < 8; k++) begin
        blocks[ch].push_back(block_addr(ch, 3 * k, 16));
        env.write_block(env.writer(k % env.num_ports), blocks[ch][k], fy_random_data(), 6'(k));
      end
    end

    // INIT_DONE interrupt, mask and W1C
    env.reg_read(REG_INT_STATUS, value);
    if ((value & INT_INIT_DONE) == 0) begin
      fy_tb_log::error("errors", $sformatf(
                       "INT_STATUS.INIT_DONE clear after initialization: %08h", value));
    end
    if (env.apb_vif.irq !== 1'b0) fy_tb_log::error("errors", "irq_o high with INT_ENABLE zero");
    env.reg_write(REG_INT_ENABLE, INT_INIT_DONE);
    #100ns;
    if (env.apb_vif.irq !== 1'b1)
      fy_tb_log::error("errors", "irq_o low with INIT_DONE set and enabled");
    clear_int(0);
    clear_int(INT_STEP_DOWN | INT_SWITCH_DONE | INT_CMD_REFUSED);
    env.reg_read(REG_INT_STATUS, value);
    if ((value & INT_INIT_DONE) == 0)
      fy_tb_log::error("errors", "INIT_DONE cleared by a write of other bits");
    clear_int(INT_INIT_DONE);
    env.reg_read(REG_INT_STATUS, value);
    #100ns;
    if ((value & INT_INIT_DONE) != 0 || env.apb_vif.irq !== 1'b0) begin
      fy_tb_log::error(
          "errors", $sformatf(
          "INIT_DONE write 1 to clear: INT_STATUS %08h, irq_o %b", value, env.apb_vif.irq));
    end

    // Exact counts within the first window, which runs for the reset value
    // of 65536 cycles. The counts reach pclk through a crossing, so they are
    // read 1 us after the last error.
    check_totals("before any error");
    for (int k = 0; k < 5; k++) inject(0);
    for (int k = 0; k < 3; k++) inject(1);
    #1us;
    env.reg_read(REG_ERR_COUNT, value);
    if (value[15:0] != 16'(env.phy[0].n_errors) || value[31:16] != 16'(env.phy[1].n_errors)) begin
      fy_tb_log::error("errors", $sformatf(
                       "ERR_COUNT %0d and %0d at cycle %0d, PHY flagged %0d and %0d",
                       value[15:0],
                       value[31:16],
                       env.device[0].cycle,
                       env.phy[0].n_errors,
                       env.phy[1].n_errors
                       ));
    end
    check_totals("after 5 and 3 errors");
    env.reg_read(REG_INT_STATUS, value);
    if ((value & INT_STEP_DOWN) != 0) fy_tb_log::error("errors", "STEP_DOWN below the threshold");

    // Step-down off at SP0, status and interrupt only. The interrupt is
    // enabled for the run and then masked with the status set.
    env.reg_write(REG_INT_ENABLE, INT_STEP_DOWN);
    window_run("SP0, step-down off", 2048, 3, 5);

    // Mask and clear with STEP_DOWN set
    env.reg_write(REG_INT_ENABLE, 0);
    env.reg_write(REG_ERR_THRESH, 0);
    inject(0);
    value = 0;
    for (int k = 0; k < 20 && (value & INT_STEP_DOWN) == 0; k++) begin
      #1us;
      env.reg_read(REG_INT_STATUS, value);
    end
    if ((value & INT_STEP_DOWN) == 0) begin
      fy_tb_log::error("errors", "no STEP_DOWN within 20 us of an error with THRESH zero");
    end
    if (env.apb_vif.irq !== 1'b0) fy_tb_log::error("errors", "irq_o high with STEP_DOWN masked");
    env.reg_write(REG_INT_ENABLE, INT_STEP_DOWN);
    #100ns;
    if (env.apb_vif.irq !== 1'b1)
      fy_tb_log::error("errors", "irq_o low with STEP_DOWN set and enabled");
    clear_int(INT_STEP_DOWN);
    #100ns;
    if (env.apb_vif.irq !== 1'b0)
      fy_tb_log::error("errors", "irq_o high after STEP_DOWN was cleared");

    // ERR_COUNT returns to zero once a window passes without errors.
    #(2.0 * 2048.0 * CclkPeriodNs[0] * 1ns);
    env.reg_read(REG_ERR_COUNT, value);
    if (value != 0)
      fy_tb_log::error("errors", $sformatf("ERR_COUNT %08h after two quiet windows", value));

    // Step-down on, SP0 to SP1 to SP2
    env.reg_write(REG_ERR_THRESH, 3);
    env.set_ctrl(env.ctrl_value | CTRL_AUTO_STEP_DOWN);
    env.reg_write(REG_ERR_WINDOW, 1024);
    step_down(1024, 3);
    step_down(1024, 3);

    // At the floor
    window_run("SP2, step-down on", 1024, 3, 5);
    env.reg_read(REG_STATUS, status);
    if ((status & STATUS_ERR_AT_FLOOR) == 0) begin
      fy_tb_log::error("errors", $sformatf("STATUS.ERR_AT_FLOOR clear at SP2, STATUS %08h", status
                       ));
    end
    #1us;
    check_totals("at the end");
    figure("errors", $sformatf(
           "PHY errors flagged %0d on channel 0 and %0d on channel 1, %0d reads",
           env.phy[0].n_errors,
           env.phy[1].n_errors,
           reads_issued
           ));
  endtask
endclass

// REGIONS REPROGRAMMED UNDER TRAFFIC
// Background traffic runs on pages that region 7 of every port keeps open,
// while regions 0 to 2 of every port are reprogrammed at random over four
// other pages between rounds of directed bursts. Each burst is offered once
// the reference model no longer allows the old table, and its outcome must
// follow the new table exactly. Denied writes are dropped by the model, so
// the final read of every block shows any that reached DRAM.
class fy_test_regions_reprog extends fy_test_feature;
  localparam int Rounds = 6;
  localparam logic [19:0] FirstPage = 20'h00400;
  localparam int NumPages = 4;

  region_t tables[MAX_PORTS][3];
  logic [AXI_ADDR_W-1:0] background_pages[$];
  bit traffic_done;
  int unsigned outcomes[2][2];  // [write][allowed]

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 500;
    foreach (outcomes[w, a]) outcomes[w][a] = 0;
  endfunction

  function bit allowed(int port, logic [19:0] page, bit write);
    for (int n = 0; n < 3; n++) begin
      if (tables[port][n].enable && page >= tables[port][n].base &&
          page <= tables[port][n].limit &&
          (write ? tables[port][n].write_ok : tables[port][n].read_ok)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task reprogram(int port);
    region_t r;
    for (int n = 0; n < 3; n++) begin
      r = '0;
      r.enable = ($urandom % 5 != 0);
      r.read_ok = 1'($urandom % 2);
      r.write_ok = 1'($urandom % 2);
      r.base = FirstPage + 20'($urandom % NumPages);
      r.limit = r.base + 20'($urandom % (NumPages - (int'(r.base) - int'(FirstPage))));
      tables[port][n] = r;
      env.write_region(port, n, r.enable, r.read_ok, r.write_ok, r.base, r.limit);
    end
  endtask

  task check_burst(fy_axi_txn txn, bit expect_ok);
    bit ok;
    ok = 1;
    if (txn.write) begin
      ok = (txn.bresp == RESP_OKAY) == expect_ok;
    end else begin
      foreach (txn.rresp[b]) if ((txn.rresp[b] == RESP_OKAY) != expect_ok) ok = 0;
    end
    outcomes[txn.write][expect_ok]++;
    if (!ok) begin
      fy_tb_log::error(
          "regions-reprog", $sformatf(
          "%s expected %s by the new regions", txn.describe(), expect_ok ? "allowed" : "denied"));
    end
  endtask

  virtual task body();
    fy_axi_txn directed[$];
    fy_axi_txn txn;
    logic [19:0] page;
    for (int k = 0; k < 4; k++) background_pages.push_back({16'h0041, 2'(k), 2'(k), 12'h000});
    env.bringup();
    for (int k = 0; k < NumPages; k++) env.fill({FirstPage + 20'(k), 12'h000}, 4096);
    foreach (background_pages[k]) env.fill(background_pages[k], 4096);
    for (int port = 0; port < env.num_ports; port++) begin
      env.write_region(port, 7, 1, 1, 1, 20'h00410, 20'h00413);
      reprogram(port);
    end

    traffic_done = 0;
    stop_traffic = 0;
    fork
      begin
        random_traffic(background_pages, 1000000, 60, 8);
        traffic_done = 1;
      end
    join_none

    for (int round = 0; round < Rounds; round++) begin
      if (round > 0) for (int port = 0; port < env.num_ports; port++) reprogram(port);
      #(env.model.region_latency + 100ns);
      directed.delete();
      for (int port = 0; port < env.num_ports; port++) begin
        for (int k = 0; k < NumPages; k++) begin
          for (int write = 0; write < 2; write++) begin
            if (write != 0 && env.read_only[port]) continue;
            txn = new();
            txn.write = 1'(write);
            txn.id = 6'(32 + k);
            txn.addr = {FirstPage + 20'(k), 12'h000} + 32'(($urandom % 120) * 32);
            txn.len = 7;
            if (txn.write) txn.fill_payload(0);
            env.master[port].submit(txn);
            directed.push_back(txn);
          end
        end
      end
      foreach (directed[k]) begin
        env.master[directed[k].port].wait_done(directed[k]);
        page = directed[k].addr[31:12];
        check_burst(directed[k], allowed(directed[k].port, page, directed[k].write));
      end
    end
    stop_traffic = 1;
    wait (traffic_done);
    env.wait_all_idle();

    // Every port open again, every block read back
    for (int port = 0; port < env.num_ports; port++) begin
      env.write_region(port, 0, 1, 1, 1, 20'h00000, 20'hFFFFF);
    end
    #(env.model.region_latency + 100ns);
    for (int k = 0; k < NumPages; k++) begin
      for (int offset = 0; offset < 4096; offset += 1024) begin
        txn = new();
        txn.write = 0;
        txn.addr = {FirstPage + 20'(k), 12'h000} + 32'(offset);
        txn.len = 31;
        env.master[(k+offset/1024)%env.num_ports].submit(txn);
      end
    end
    env.wait_all_idle();

    figure("regions-reprog", $sformatf(
           "%0d rounds: reads allowed %0d, denied %0d, writes allowed %0d, denied %0d",
           Rounds,
           outcomes[0][1],
           outcomes[0][0],
           outcomes[1][1],
           outcomes[1][0]
           ));
    foreach (outcomes[w, a]) begin
      if (outcomes[w][a] == 0) begin
        fy_tb_log::error("regions-reprog", $sformatf(
                         "no %s %s burst", a != 0 ? "allowed" : "denied", w != 0 ? "write" : "read"
                         ));
      end
    end
  endtask
endclass

// APB ERROR RESPONSES
// Unmapped addresses, table writes refused while a table is active or locked
// by a switch, and CMD refused while a command is pending. Each refused write
// must leave every register as it was. Read-only fields ignore writes
// without PSLVERR, and the registers of a port the variant does not have
// read as zero.
class fy_test_apb_errors extends fy_test_feature;
  logic [11:0] rw_addrs[$];
  logic [31:0] rw_values[$];
  int unsigned refused;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 12;
    refused = 0;
  endfunction

  // Every read-write register of the variant, read into rw_values.
  task read_rw_registers();
    logic [31:0] value;
    if (rw_addrs.size() == 0) begin
      rw_addrs = '{
          12'h000,
          12'h010,
          12'h014,
          12'h018,
          12'h01C,
          12'h020,
          12'h024,
          12'h028,
          12'h02C,
          12'h030,
          12'h034,
          12'h03C
      };
      for (int port = 0; port < env.num_ports; port++) begin
        for (int offset = 0; offset <= 'h10; offset += 4)
        rw_addrs.push_back(port_reg(port, 12'(offset)));
        for (int offset = 'h40; offset <= 'h7C; offset += 4) begin
          rw_addrs.push_back(port_reg(port, 12'(offset)));
        end
      end
      for (int sp = 0; sp < NUM_SP; sp++) begin
        for (int k = 0; k < 21; k++) rw_addrs.push_back(REG_TIMING_BASE + 12'(sp * 'h80 + 4 * k));
        for (int k = 0; k < 8; k++) rw_addrs.push_back(REG_MRW_BASE + 12'(sp * 'h40 + 4 * k));
      end
    end
    rw_values.delete();
    foreach (rw_addrs[k]) begin
      env.reg_read(rw_addrs[k], value);
      rw_values.push_back(value);
    end
  endtask

  task compare_rw_registers(string when);
    logic [31:0] old_value[$];
    old_value = rw_values;
    read_rw_registers();
    foreach (rw_addrs[k]) begin
      if (rw_values[k] !== old_value[k]) begin
        fy_tb_log::error("apb-errors", $sformatf(
                         "%s: register %03h changed from %08h to %08h",
                         when,
                         rw_addrs[k],
                         old_value[k],
                         rw_values[k]
                         ));
      end
    end
  endtask

  task unmapped(logic [11:0] addr);
    logic [31:0] value;
    env.reg_read(addr, value, 1);
    if (value !== 0)
      fy_tb_log::error("apb-errors", $sformatf("unmapped %03h reads %08h", addr, value));
    env.reg_write(addr, 32'hA5C3_5A3C, 1);
    env.reg_read(addr, value, 1);
    if (value !== 0) begin
      fy_tb_log::error("apb-errors", $sformatf("unmapped %03h reads %08h after a write", addr, value
                       ));
    end
    refused++;
  endtask

  // A refused table write: PSLVERR and the old value kept.
  task refused_write(logic [11:0] addr, logic [31:0] data, string why);
    logic [31:0] old_value;
    logic [31:0] new_value;
    env.reg_read(addr, old_value);
    env.reg_write(addr, data, 1);
    env.reg_read(addr, new_value);
    if (new_value !== old_value) begin
      fy_tb_log::error("apb-errors", $sformatf(
                       "%s: refused write of %08h to %03h changed it from %08h to %08h",
                       why,
                       data,
                       addr,
                       old_value,
                       new_value
                       ));
    end
    refused++;
  endtask

  task accepted_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] new_value;
    env.reg_write(addr, data, 0);
    env.reg_read(addr, new_value);
    if (new_value !== data) begin
      fy_tb_log::error("apb-errors", $sformatf(
                       "write of %08h to %03h reads %08h", data, addr, new_value));
    end
  endtask

  task readonly_write(logic [11:0] addr);
    logic [31:0] old_value;
    logic [31:0] new_value;
    env.reg_read(addr, old_value);
    env.reg_write(addr, ~old_value, 0);
    env.reg_read(addr, new_value);
    if (new_value !== old_value) begin
      fy_tb_log::error(
          "apb-errors", $sformatf(
          "read-only %03h changed from %08h to %08h by a write", addr, old_value, new_value));
    end
  endtask

  task wait_switch_idle(time limit);
    logic [31:0] status;
    time started;
    started = $time;
    do begin
      #500ns;
      env.reg_read(REG_STATUS, status);
    end while ((status & (STATUS_SWITCH_BUSY | STATUS_CMD_PENDING)) != 0 &&
               $time - started < limit);
    if ((status & (STATUS_SWITCH_BUSY | STATUS_CMD_PENDING)) != 0) begin
      fy_tb_log::error("apb-errors", $sformatf(
                       "switch not finished after %0t, STATUS %08h", limit, status));
    end
  endtask

  virtual task body();
    logic [11:0] holes[$];
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] entry;
    fy_axi_txn txn;
    time started;
    int unsigned cmd_refusals;
    int sp;
    int target;
    env.bringup();

    // Unmapped addresses
    read_rw_registers();
    holes = '{
        12'h04C,
        12'h050,
        12'h080,
        12'h0FC,
        12'h114,
        12'h118,
        12'h11C,
        12'h13C,
        12'h194,
        12'h1BC,
        12'h300,
        12'h37C,
        12'h3FC,
        12'h454,
        12'h47C,
        12'h4D4,
        12'h554,
        12'h580,
        12'h5FC,
        12'h620,
        12'h63C,
        12'h660,
        12'h6A0,
        12'h6C0,
        12'h800,
        12'hFFC
    };
    if (env.num_ports == MAX_PORTS) holes.push_back(12'h2BC);
    foreach (holes[k]) unmapped(holes[k]);
    compare_rw_registers("after the unmapped writes");

    // Read-only registers ignore writes without an error.
    readonly_write(REG_ERR_COUNT);
    readonly_write(REG_ERR_TOTAL0);
    readonly_write(REG_ERR_TOTAL1);
    readonly_write(port_reg(0, REG_RD_BYTES_LO));
    readonly_write(port_reg(0, REG_LAT_MAX));

    // Ports the variant does not have
    for (int port = env.num_ports; port < MAX_PORTS; port++) begin
      env.reg_write(port_reg(port, 12'h000), 32'h0000_0200);
      env.reg_write(port_reg(port, 12'h040), 32'h1000_0010);
      for (int offset = 0; offset < 'h80; offset += 4) begin
        if ((offset >= 'h14 && offset <= 'h1C) || offset == 'h3C) continue;
        env.reg_read(port_reg(port, 12'(offset)), value);
        if (value !== 0) begin
          fy_tb_log::error("apb-errors", $sformatf(
                           "absent port %0d register +%02h reads %08h", port, offset, value));
        end
      end
    end

    // The active table, SP0 after initialization
    current_sp(sp);
    refused_write(REG_TIMING_BASE + 12'(sp * 'h80), 32'h0000_0009, "active timing table");
    refused_write(REG_TIMING_BASE + 12'(sp * 'h80 + 'h50), 32'h0000_0011, "active timing table");
    refused_write(REG_MRW_BASE + 12'(sp * 'h40 + 4 * 7), 32'h0004_3322, "active MRW table");

    // The other tables take writes.
    for (int other = 0; other < NUM_SP; other++) begin
      if (other == sp) continue;
      env.reg_read(REG_TIMING_BASE + 12'(other * 'h80), value);
      accepted_write(REG_TIMING_BASE + 12'(other * 'h80), value);
      accepted_write(REG_MRW_BASE + 12'(other * 'h40 + 4 * 7), 32'h0004_3322);
      accepted_write(REG_MRW_BASE + 12'(other * 'h40 + 4 * 7), 32'h0000_0000);
    end

    // A slow PHY keeps the switch running, so its target table stays locked
    // and a second command stays pending long enough to be refused.
    for (int ch = 0; ch < NUM_CHANNELS; ch++) env.phy[ch].ack_delay_cycles = 2000;
    target = (sp == 0) ? 1 : 0;
    read_rw_registers();
    env.reg_write(REG_CMD, cmd_value(target));
    started = $time;
    do begin
      env.reg_read(REG_STATUS, status);
    end while ((status & STATUS_SWITCH_BUSY) == 0 && $time - started < 20us);
    if ((status & STATUS_SWITCH_BUSY) == 0) begin
      fy_tb_log::error("apb-errors", "STATUS.SWITCH_BUSY not seen within 20 us of CMD");
    end
    env.reg_read(REG_TIMING_BASE + 12'(target * 'h80), value);
    refused_write(REG_TIMING_BASE + 12'(target * 'h80), value, "timing table locked by a switch");
    env.reg_read(REG_MRW_BASE + 12'(target * 'h40), entry);
    refused_write(REG_MRW_BASE + 12'(target * 'h40), entry, "MRW table locked by a switch");

    // Commands while one is pending. The expected response follows
    // CMD_PENDING as read just before each write, and every refused write
    // must set INT_STATUS.CMD_REFUSED. CMD_PENDING lasts only a few cycles,
    // so no other access may come between the accepted CMD write, the
    // STATUS read and the refused write.
    cmd_refusals = 0;
    clear_int(INT_CMD_REFUSED);
    env.reg_read(REG_INT_STATUS, value);
    if ((value & INT_CMD_REFUSED) != 0) begin
      fy_tb_log::error("apb-errors", $sformatf(
                       "INT_STATUS.CMD_REFUSED still set after its clear, INT_STATUS %08h", value));
    end
    for (int k = 0; k < 3; k++) begin
      bit pending;
      env.reg_read(REG_STATUS, status);
      pending = (status & STATUS_CMD_PENDING) != 0;
      if (!pending && (status & STATUS_SWITCH_BUSY) == 0) break;
      env.reg_write(REG_CMD, cmd_value(target), pending);
      if (pending) begin
        cmd_refusals++;
        refused++;
        env.reg_read(REG_INT_STATUS, value);
        if ((value & INT_CMD_REFUSED) == 0) begin
          fy_tb_log::error("apb-errors", $sformatf(
                           "INT_STATUS.CMD_REFUSED clear after a CMD write refused with PSLVERR, INT_STATUS %08h",
                           value));
        end
        clear_int(INT_CMD_REFUSED);
      end
    end
    if (cmd_refusals == 0) fy_tb_log::error("apb-errors", "no CMD write met a pending command");
    wait_switch_idle(400us);
    compare_rw_registers("after the refused table writes");
    for (int ch = 0; ch < NUM_CHANNELS; ch++) env.phy[ch].ack_delay_cycles = 4;

    // The new set point's table is now the active one, and the old one is free.
    current_sp(sp);
    if (sp != target)
      fy_tb_log::error("apb-errors", $sformatf("at SP%0d after a switch to SP%0d", sp, target));
    refused_write(REG_TIMING_BASE + 12'(sp * 'h80), 32'h0000_0009, "active timing table");
    refused_write(REG_MRW_BASE + 12'(sp * 'h40 + 4 * 7), 32'h0004_3322, "active MRW table");
    accepted_write(REG_MRW_BASE + 12'(7 * 4), 32'h0004_3322);
    accepted_write(REG_MRW_BASE + 12'(7 * 4), 32'h0000_0000);

    // Traffic still runs after every refusal.
    for (int port = 0; port < env.num_ports; port++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        env.write_block(env.writer(port), block_addr(ch, 4 * port + ch, 17), fy_random_data(),
                        6'(port));
        env.read_block(port, block_addr(ch, 4 * port + ch, 17), txn, 6'(port));
        env.read_block((port + 1) % env.num_ports, block_addr(ch, 4 * port + ch, 17), txn, 6'h3F);
      end
    end
    figure("apb-errors", $sformatf(
           "%0d refused accesses checked (%0d unmapped addresses, %0d CMD writes while pending)",
           refused,
           holes.size(),
           cmd_refusals
           ));
  endtask
endclass

// TEST SELECTION
function automatic fy_test fy_make_feature_test(string name, fy_tb_env env);
  fy_test_powerdown powerdown;
  fy_test_selfrefresh selfrefresh;
  fy_test_counters counters;
  fy_test_errors errors;
  fy_test_regions_reprog regions_reprog;
  fy_test_apb_errors apb_errors;
  case (name)
    "powerdown": begin
      powerdown = new(env);
      return powerdown;
    end
    "selfrefresh": begin
      selfrefresh = new(env);
      return selfrefresh;
    end
    "counters": begin
      counters = new(env);
      return counters;
    end
    "errors": begin
      errors = new(env);
      return errors;
    end
    "regions-reprog": begin
      regions_reprog = new(env);
      return regions_reprog;
    end
    "apb-errors": begin
      apb_errors = new(env);
      return apb_errors;
    end
    default: return fy_make_p3rt_test(name, env);
  endcase
endfunction
