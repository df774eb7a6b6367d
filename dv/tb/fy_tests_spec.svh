// SEQUENCER COMMANDS AT THE PHY
// Row-slot commands of both channels, sampled at the falling edge of cclk,
// where the slot holds what the device takes at the next rising edge. Each
// MRW keeps the cycle of the next command of either slot, so its delay can
// be checked once that command has come.
class fy_seq_watch;
  typedef struct {
    longint cycle;
    phy_cmd_e cmd;
    logic [MR_ADDR_W-1:0] mr_addr;
    logic [MR_DATA_W-1:0] mr_data;
    longint next_cycle;  // -1 while no command has followed
  } seq_event_t;

  fy_tb_env env;
  longint cycle[NUM_CHANNELS];
  seq_event_t events[NUM_CHANNELS][$];
  int open_mrw[NUM_CHANNELS];  // MRW still waiting for its next command, or -1

  function new(fy_tb_env env);
    this.env = env;
    foreach (cycle[ch]) begin
      cycle[ch] = 0;
      open_mrw[ch] = -1;
    end
  endfunction

  task run();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      automatic int c = ch;
      fork
        forever begin
          @(negedge env.phy_vif[c].clk);
          sample(c);
        end
      join_none
    end
  endtask

  function void sample(int ch);
    phy_cmd_t row_cmd;
    phy_cmd_t col_cmd;
    seq_event_t e;
    cycle[ch]++;
    row_cmd = env.phy_vif[ch].cmd[0];
    col_cmd = env.phy_vif[ch].cmd[1];
    if ((row_cmd.cmd != CMD_NOP || col_cmd.cmd != CMD_NOP) && open_mrw[ch] >= 0) begin
      events[ch][open_mrw[ch]].next_cycle = cycle[ch];
      open_mrw[ch] = -1;
    end
    if (row_cmd.cmd inside {CMD_MRW, CMD_SRE, CMD_SRX, CMD_REFAB}) begin
      e.cycle = cycle[ch];
      e.cmd = row_cmd.cmd;
      e.mr_addr = row_cmd.mr_addr;
      e.mr_data = row_cmd.mr_data;
      e.next_cycle = -1;
      events[ch].push_back(e);
      if (row_cmd.cmd == CMD_MRW) open_mrw[ch] = events[ch].size() - 1;
    end
  endfunction

  // Index of the first event of kind cmd at or after from, or -1.
  function int find(int ch, int from, phy_cmd_e cmd);
    for (int k = from; k < events[ch].size(); k++) if (events[ch][k].cmd == cmd) return k;
    return -1;
  endfunction

  function int unsigned count(int ch, int from, int to, phy_cmd_e cmd);
    int unsigned n;
    n = 0;
    for (int k = from; k < to && k < events[ch].size(); k++) if (events[ch][k].cmd == cmd) n++;
    return n;
  endfunction
endclass

// Frame of the directed tests of single specification statements.
class fy_test_spec extends fy_test_feature;
  localparam int MrwEntries = 8;
  localparam int CtrlBootSpShift = 8;

  function new(fy_tb_env env);
    super.new(env);
  endfunction

  static function logic [31:0] mrw_word(bit valid, bit late, int delay, int mr_data, int mr_addr);
    return {valid, late, 6'd0, 8'(delay), 8'(mr_data), 8'(mr_addr)};
  endfunction

  function logic [11:0] mrw_reg(int sp, int entry);
    return REG_MRW_BASE + 12'(sp * 'h40 + 4 * entry);
  endfunction

  // The entry that names the set point to the device model, before the
  // clock change, as env.program_mrw writes it.
  function logic [31:0] named_entry(int sp);
    return mrw_word(1, 0, 4, sp, env.dev_cfg.fsp_mr_addr);
  endfunction

  task poll_reg(logic [11:0] addr, logic [31:0] mask, logic [31:0] value, time limit,
                output logic [31:0] last);
    time started;
    started = $time;
    do begin
      env.reg_read(addr, last);
      if ((last & mask) == value) return;
      #100ns;
    end while ($time - started < limit);
  endtask

  task wait_cmd_free(string name);
    logic [31:0] status;
    poll_reg(REG_STATUS, STATUS_CMD_PENDING, 0, 20us, status);
    if ((status & STATUS_CMD_PENDING) != 0) begin
      fy_tb_log::error(name, $sformatf("STATUS.CMD_PENDING still set after 20 us, STATUS %08h",
                                       status));
    end
  endtask

  // STATUS with a set point, INIT_DONE and no switch or command running.
  task wait_settled(string name, time limit, output logic [31:0] status);
    poll_reg(REG_STATUS, STATUS_INIT_DONE | STATUS_SWITCH_BUSY | STATUS_CMD_PENDING,
             STATUS_INIT_DONE, limit, status);
    if ((status & (STATUS_INIT_DONE | STATUS_SWITCH_BUSY | STATUS_CMD_PENDING)) !=
        STATUS_INIT_DONE) begin
      fy_tb_log::error(name, $sformatf("STATUS %08h after %0t, expected INIT_DONE and no switch",
                                       status, limit));
    end
  endtask

  // A bit expected clear is read once an event would have crossed into pclk.
  task expect_int(string name, logic [31:0] bit_mask, bit set, string when);
    logic [31:0] value;
    if (set) begin
      poll_reg(REG_INT_STATUS, bit_mask, bit_mask, 20us, value);
    end else begin
      #2us;
      env.reg_read(REG_INT_STATUS, value);
    end
    if (((value & bit_mask) != 0) != set) begin
      fy_tb_log::error(name, $sformatf("%s: INT_STATUS %08h, bit %08h expected %0s", when, value,
                                       bit_mask, set ? "set" : "clear"));
    end
  endtask

  // Blocks of one row over both channels and every bank group, written with
  // random data.
  task write_pool(int row, int unsigned count, output logic [AXI_ADDR_W-1:0] pool[$]);
    pool.delete();
    for (int k = 0; k < count; k++) begin
      pool.push_back(block_addr(k % 2, k, row));
      env.write_block(env.writer(k % env.num_ports), pool[k], fy_random_data(), 6'(k));
    end
  endtask

  task read_pool(logic [AXI_ADDR_W-1:0] pool[$], int shift);
    fy_axi_txn txn;
    foreach (pool[k]) env.read_block((k + shift) % env.num_ports, pool[k], txn, 6'h2A);
  endtask

  function int unsigned srx_count(int ch);
    return env.device[ch].n_srx;
  endfunction
endclass

// MRW TABLES AT INITIALIZATION AND IN SWITCHES
// Each set point's table holds the entry that names its set point to the
// device model, before the clock change, and seven more of random address,
// value, delay and AFTER flag, about one in four of them invalid. The block
// boots at a set point drawn from the seed and then switches between every
// pair of set points, in hold and drain mode in turn. At the PHY, on each
// channel:
// - initialization issues every valid entry of the boot table in table
//   order, both flags alike, before its REFab;
// - a switch issues the valid entries of the target without AFTER before
//   its SRE and those with AFTER after its SRX, each in table order;
// - the next command of either slot follows each MRW by at least its delay
//   plus one cycle;
// - a self-refresh entry and exit issue no MRW.
class fy_test_mrw_tables extends fy_test_spec;
  logic [31:0] words[NUM_SP][MrwEntries];
  fy_seq_watch watch;
  int unsigned mrw_checked;
  int unsigned delays_checked;
  int unsigned delays_open;
  longint margin_min;  // smallest gap to the next command less the delay and one

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 48;
    mrw_checked = 0;
    delays_checked = 0;
    delays_open = 0;
    margin_min = -1;
  endfunction

  function void draw_tables();
    int named;
    logic [7:0] mr_addr;
    for (int sp = 0; sp < NUM_SP; sp++) begin
      named = $urandom % 4;
      for (int k = 0; k < MrwEntries; k++) begin
        if (k == named) begin
          words[sp][k] = mrw_word(1, 0, fy_urand_range(0, 6), sp, env.dev_cfg.fsp_mr_addr);
        end else begin
          do mr_addr = 8'($urandom); while (mr_addr == 8'(env.dev_cfg.fsp_mr_addr));
          words[sp][k] = mrw_word($urandom % 4 != 0, 1'($urandom % 2), fy_urand_range(0, 6),
                                  $urandom, int'(mr_addr));
        end
      end
    end
  endfunction

  // Valid entries of a table in order: all (phase 0), without AFTER (1) or
  // with AFTER (2).
  function void expected_entries(int sp, int phase, output logic [31:0] list[$]);
    list.delete();
    for (int k = 0; k < MrwEntries; k++) begin
      if (words[sp][k][31] && (phase == 0 || words[sp][k][30] == (phase == 2))) begin
        list.push_back(words[sp][k]);
      end
    end
  endfunction

  // The MRW events of a channel in [from, to) against the expected entries.
  function void compare(string what, int ch, int from, int to, logic [31:0] want[$]);
    fy_seq_watch::seq_event_t e;
    int n;
    longint gap;
    n = 0;
    for (int k = from; k < to; k++) begin
      e = watch.events[ch][k];
      if (e.cmd != CMD_MRW) continue;
      if (n >= want.size()) begin
        fy_tb_log::error("mrw-tables", $sformatf(
                         "%s, channel %0d: MRW %02h=%02h beyond the %0d entries expected", what, ch,
                         e.mr_addr, e.mr_data, want.size()));
      end else begin
        if (e.mr_addr !== want[n][7:0] || e.mr_data !== want[n][15:8]) begin
          fy_tb_log::error("mrw-tables", $sformatf(
                           "%s, channel %0d: MRW %0d is %02h=%02h, expected %02h=%02h", what, ch,
                           n, e.mr_addr, e.mr_data, want[n][7:0], want[n][15:8]));
        end else begin
          mrw_checked++;
        end
        if (e.next_cycle < 0) begin
          delays_open++;
        end else begin
          gap = e.next_cycle - e.cycle - longint'(want[n][23:16]) - 1;
          if (gap < 0) begin
            fy_tb_log::error("mrw-tables", $sformatf(
                             "%s, channel %0d: next command %0d cycles after MRW %02h=%02h, delay %0d",
                             what, ch, e.next_cycle - e.cycle, e.mr_addr, e.mr_data,
                             want[n][23:16]));
          end
          if (delays_checked == 0 || gap < margin_min) margin_min = gap;
          delays_checked++;
        end
      end
      n++;
    end
    if (n < want.size()) begin
      fy_tb_log::error("mrw-tables", $sformatf(
                       "%s, channel %0d: %0d MRW, expected %0d", what, ch, n, want.size()));
    end
  endfunction

  function void check_switch(int from_sp, int to_sp, int mark[NUM_CHANNELS]);
    string what;
    logic [31:0] ahead[$];
    logic [31:0] behind[$];
    int sre;
    int srx;
    what = $sformatf("switch SP%0d to SP%0d", from_sp, to_sp);
    expected_entries(to_sp, 1, ahead);
    expected_entries(to_sp, 2, behind);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sre = watch.find(ch, mark[ch], CMD_SRE);
      srx = (sre < 0) ? -1 : watch.find(ch, sre + 1, CMD_SRX);
      if (sre < 0 || srx < 0) begin
        fy_tb_log::error("mrw-tables", $sformatf("%s, channel %0d: no SRE and SRX seen", what, ch));
        continue;
      end
      if (watch.count(ch, mark[ch], watch.events[ch].size(), CMD_SRE) != 1 ||
          watch.count(ch, mark[ch], watch.events[ch].size(), CMD_SRX) != 1) begin
        fy_tb_log::error("mrw-tables", $sformatf("%s, channel %0d: more than one SRE or SRX", what,
                                                 ch));
      end
      compare({what, ", before the clock change"}, ch, mark[ch], sre, ahead);
      compare({what, ", after the clock change"}, ch, srx + 1, watch.events[ch].size(), behind);
    end
  endfunction

  task traffic_round(int round);
    fy_axi_txn txn;
    logic [AXI_ADDR_W-1:0] addr;
    for (int k = 0; k < 8; k++) begin
      addr = block_addr(k % 2, 8 * (round % 4) + k, 40 + round % 3);
      env.write_block(env.writer(k % env.num_ports), addr, fy_random_data(), 6'(k), 0);
      env.read_block((k + 1) % env.num_ports, addr, txn, 6'(k), 0);
    end
  endtask

  virtual task body();
    logic [31:0] status;
    logic [31:0] all[$];
    int boot_sp;
    int sp;
    int order[6];
    int mark[NUM_CHANNELS];
    int refab;
    bit reached;

    // Reset release, tables and initialization at the drawn boot set point
    env.rst_vif.cresetn = 1'b0;
    env.apb_vif.presetn = 1'b0;
    for (int port = 0; port < env.num_ports; port++) env.axi_vif[port].aresetn = 1'b0;
    #200ns;
    env.apb_vif.presetn = 1'b1;
    for (int port = 0; port < env.num_ports; port++) env.axi_vif[port].aresetn = 1'b1;
    env.rst_vif.cresetn = 1'b1;
    #100ns;
    draw_tables();
    env.program_timing();
    for (int s = 0; s < NUM_SP; s++) begin
      for (int k = 0; k < MrwEntries; k++) env.reg_write(mrw_reg(s, k), words[s][k]);
    end
    watch = new(env);
    watch.run();
    boot_sp = $urandom % NUM_SP;
    env.set_ctrl(CTRL_REFRESH_EN | CTRL_INIT_EN | (32'(boot_sp) << CtrlBootSpShift));
    env.wait_init_done();
    env.set_ctrl(env.ctrl_value | CTRL_ADMIT_EN);
    start_monitor();
    start_power_watch();

    // Initialization
    read_status(status);
    if (int'(status[1:0]) != boot_sp || env.clk_vif.cur_sp !== 2'(boot_sp)) begin
      fy_tb_log::error("mrw-tables", $sformatf(
                       "booted with BOOT_SP %0d: STATUS %08h, cclk at SP%0d", boot_sp, status,
                       env.clk_vif.cur_sp));
    end
    expected_entries(boot_sp, 0, all);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      refab = watch.find(ch, 0, CMD_REFAB);
      if (refab < 0) begin
        fy_tb_log::error("mrw-tables", $sformatf("channel %0d: no REFab at initialization", ch));
        continue;
      end
      compare($sformatf("initialization at SP%0d", boot_sp), ch, 0, refab, all);
    end

    // Every ordered pair of set points, hold and drain mode in turn
    order = '{(boot_sp + 1) % 3, (boot_sp + 2) % 3, boot_sp, (boot_sp + 2) % 3, (boot_sp + 1) % 3,
              boot_sp};
    sp = boot_sp;
    foreach (order[k]) begin
      if (k % 2 == 1) env.set_ctrl(env.ctrl_value | CTRL_DRAIN_MODE);
      else env.set_ctrl(env.ctrl_value & ~CTRL_DRAIN_MODE);
      traffic_round(k);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) mark[ch] = watch.events[ch].size();
      switch_to(order[k]);
      env.wait_all_idle();
      #1us;
      check_switch(sp, order[k], mark);
      sp = order[k];
    end

    // Self-refresh entry and exit by command
    for (int ch = 0; ch < NUM_CHANNELS; ch++) mark[ch] = watch.events[ch].size();
    env.reg_write(REG_CMD, CMD_SR_ENTER);
    wait_power_state(1, 1, 20us, reached);
    if (!reached) fy_tb_log::error("mrw-tables", "no self-refresh 20 us after the entry command");
    env.reg_write(REG_CMD, CMD_SR_EXIT);
    wait_power_state(0, 0, 20us, reached);
    if (!reached) fy_tb_log::error("mrw-tables", "still in self-refresh 20 us after the exit command");
    traffic_round(7);
    env.wait_all_idle();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (watch.count(ch, mark[ch], watch.events[ch].size(), CMD_MRW) != 0) begin
        fy_tb_log::error("mrw-tables", $sformatf(
                         "channel %0d: %0d MRW in a self-refresh entry and exit", ch,
                         watch.count(ch, mark[ch], watch.events[ch].size(), CMD_MRW)));
      end
    end

    figure("mrw-tables", $sformatf(
           "boot SP%0d, %0d MRW compared, %0d delays checked (smallest margin past delay plus one %0d cycles), %0d without a next command yet",
           boot_sp, mrw_checked, delays_checked, margin_min, delays_open));
    if (delays_checked == 0) fy_tb_log::error("mrw-tables", "no MRW delay checked");
  endtask
endclass

// COMMANDS AROUND SELF-REFRESH
// Self-refresh is entered by command. A second entry command while in
// self-refresh must be dropped: no PSLVERR, INT_STATUS.CMD_REFUSED set, no
// SRX or further SRE, STATUS.SELF_REFRESH still set. A switch command then
// ends self-refresh with SRX on both channels and moves to its target, with
// SWITCH_DONE and no CMD_REFUSED.
class fy_test_sr_commands extends fy_test_spec;
  logic [AXI_ADDR_W-1:0] pool[$];

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 8;
  endfunction

  virtual task body();
    logic [31:0] status;
    int unsigned sre_before[NUM_CHANNELS];
    int unsigned srx_before[NUM_CHANNELS];
    int sp;
    int target;
    bit reached;

    env.bringup();
    start_monitor();
    start_power_watch();
    write_pool(50, 8, pool);
    expect_int("sr-commands", INT_CMD_REFUSED, 0, "after initialization");

    // Entry by command
    env.reg_write(REG_CMD, CMD_SR_ENTER);
    wait_power_state(1, 1, 20us, reached);
    if (!reached) fy_tb_log::error("sr-commands", "no self-refresh 20 us after the entry command");
    expect_int("sr-commands", INT_CMD_REFUSED, 0, "after the first entry command");

    // Entry again while in self-refresh
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sre_before[ch] = env.device[ch].n_sre;
      srx_before[ch] = srx_count(ch);
    end
    env.reg_write(REG_CMD, CMD_SR_ENTER);
    expect_int("sr-commands", INT_CMD_REFUSED, 1, "entry command in self-refresh");
    #5us;
    read_status(status);
    if ((status & STATUS_SELF_REFRESH) == 0) begin
      fy_tb_log::error("sr-commands", $sformatf(
                       "STATUS %08h without SELF_REFRESH after a refused entry command", status));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!env.device[ch].self_refresh || env.device[ch].n_sre != sre_before[ch] ||
          srx_count(ch) != srx_before[ch]) begin
        fy_tb_log::error("sr-commands", $sformatf(
                         "channel %0d after a refused entry command: %0d SRE, %0d SRX, in self-refresh %0b",
                         ch, env.device[ch].n_sre - sre_before[ch], srx_count(ch) - srx_before[ch],
                         env.device[ch].self_refresh));
      end
    end

    // A switch command ends self-refresh
    clear_int(INT_CMD_REFUSED | INT_SWITCH_DONE);
    current_sp(sp);
    target = (sp + 1 + $urandom % 2) % NUM_SP;
    switch_to(target);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (srx_count(ch) == srx_before[ch] || env.device[ch].self_refresh) begin
        fy_tb_log::error("sr-commands", $sformatf(
                         "channel %0d after a switch command in self-refresh: %0d SRX, in self-refresh %0b",
                         ch, srx_count(ch) - srx_before[ch], env.device[ch].self_refresh));
      end
    end
    read_status(status);
    if ((status & STATUS_SELF_REFRESH) != 0) begin
      fy_tb_log::error("sr-commands", $sformatf(
                       "STATUS %08h with SELF_REFRESH after the switch to SP%0d", status, target));
    end
    expect_int("sr-commands", INT_SWITCH_DONE, 1, "switch command in self-refresh");
    expect_int("sr-commands", INT_CMD_REFUSED, 0, "switch command in self-refresh");
    read_pool(pool, 1);
    figure("sr-commands", $sformatf(
           "entry command in self-refresh refused, switch command from self-refresh SP%0d to SP%0d",
           sp, target));
  endtask
endclass

// COMMAND WHILE ANOTHER WAITS
// A slow PHY keeps a first switch running. A second switch command, written
// once CMD_PENDING has cleared, must wait and then be served, so it is not
// refused. A third switch command and a self-refresh entry command written
// while the second waits must be dropped with INT_STATUS.CMD_REFUSED and no
// PSLVERR. At the end the block runs at the second target after exactly two
// rate changes, and two SWITCH_DONE events have been raised.
class fy_test_cmd_queue extends fy_test_spec;
  logic [AXI_ADDR_W-1:0] pool[$];

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 8;
  endfunction

  // The first switch has not reached its SRX, so the second still waits.
  task check_first_running(int unsigned srx_before, string when);
    if (srx_count(0) != srx_before) begin
      fy_tb_log::error("cmd-queue", $sformatf(
                       "%s: the first switch had already ended, so no command was waiting", when));
    end
  endtask

  virtual task body();
    logic [31:0] status;
    int unsigned srx_before;
    int unsigned sre_before;
    int unsigned rates_before;
    int start_sp;
    int first;
    int second;
    int third;

    env.bringup();
    start_monitor();
    write_pool(51, 8, pool);
    current_sp(start_sp);
    first = (start_sp + 1) % NUM_SP;
    second = (start_sp + 2) % NUM_SP;
    third = start_sp;
    clear_int(INT_CMD_REFUSED | INT_SWITCH_DONE);
    srx_before = srx_count(0);
    sre_before = env.device[0].n_sre;
    rates_before = env.device[0].n_rate_changes;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) env.phy[ch].ack_delay_cycles = 2000;

    env.reg_write(REG_CMD, cmd_value(first));
    poll_reg(REG_STATUS, STATUS_SWITCH_BUSY, STATUS_SWITCH_BUSY, 20us, status);
    if ((status & STATUS_SWITCH_BUSY) == 0) begin
      fy_tb_log::error("cmd-queue", "STATUS.SWITCH_BUSY not seen within 20 us of the first command");
    end
    wait_cmd_free("cmd-queue");

    // Second command, served after the first
    check_first_running(srx_before, "second command");
    env.reg_write(REG_CMD, cmd_value(second));
    wait_cmd_free("cmd-queue");
    #1us;
    expect_int("cmd-queue", INT_CMD_REFUSED, 0, "second command while the first ran");

    // Third command and a self-refresh entry while the second waits
    check_first_running(srx_before, "third command");
    env.reg_write(REG_CMD, cmd_value(third));
    expect_int("cmd-queue", INT_CMD_REFUSED, 1, "third command while the second waited");
    wait_cmd_free("cmd-queue");
    clear_int(INT_CMD_REFUSED);
    check_first_running(srx_before, "self-refresh entry command");
    env.reg_write(REG_CMD, CMD_SR_ENTER);
    expect_int("cmd-queue", INT_CMD_REFUSED, 1, "self-refresh entry while the second waited");
    check_first_running(srx_before, "end of the commands");
    for (int ch = 0; ch < NUM_CHANNELS; ch++) env.phy[ch].ack_delay_cycles = 4;

    // Both switches end, and nothing follows them
    poll_reg(REG_STATUS, 32'h3 | STATUS_SWITCH_BUSY | STATUS_CMD_PENDING, 32'(second), 400us,
             status);
    #20us;
    read_status(status);
    if (int'(status[1:0]) != second || (status & (STATUS_SWITCH_BUSY | STATUS_SELF_REFRESH)) != 0)
        begin
      fy_tb_log::error("cmd-queue", $sformatf(
                       "STATUS %08h at the end, expected SP%0d with no switch or self-refresh",
                       status, second));
    end
    if (env.clk_vif.cur_sp !== 2'(second)) begin
      fy_tb_log::error("cmd-queue", $sformatf("cclk at SP%0d, expected SP%0d", env.clk_vif.cur_sp,
                                              second));
    end
    if (env.device[0].n_rate_changes != rates_before + 2 || env.device[0].n_sre != sre_before + 2)
        begin
      fy_tb_log::error("cmd-queue", $sformatf(
                       "%0d rate changes and %0d SRE after three switch commands, expected 2 and 2",
                       env.device[0].n_rate_changes - rates_before, env.device[0].n_sre - sre_before));
    end
    expect_int("cmd-queue", INT_SWITCH_DONE, 1, "after the two switches");
    read_pool(pool, 2);
    figure("cmd-queue", $sformatf(
           "SP%0d to SP%0d, SP%0d waiting, SP%0d and self-refresh entry refused",
           start_sp, first, second, third));
  endtask
endclass

// APB RESET DURING A SWITCH
// Each round requests a switch with a slow PHY and asserts presetn_i at one
// point of it: at the rise of the PHY request, at the rise of the clock
// generator request, and just after the SRX. The table has been copied by
// then, so the switch must run to its end: the set point and cclk at the
// target, one rate change and one SRX per channel, no new initialization,
// and STATUS showing the target once the reset has ended. DRAM content must
// survive, so every block written before reads back after CTRL.ADMIT_EN is
// set again. A last round asserts presetn_i right after the CMD write, where
// the switch may be dropped or completed, and checks that the outcome is
// one of the two.
class fy_test_apb_reset_switch extends fy_test_spec;
  logic [AXI_ADDR_W-1:0] pool[$];

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 64;
  endfunction

  task wait_point(int point, int unsigned srx_before, output bit seen);
    time started;
    started = $time;
    seen = 0;
    while (!seen && $time - started < 200us) begin
      case (point)
        0: seen = env.phy_vif[0].req === 1'b1;
        1: seen = env.clk_vif.req === 1'b1;
        default: seen = srx_count(0) > srx_before;
      endcase
      if (!seen) #1ns;
    end
  endtask

  task apb_reset_pulse();
    #(fy_urand_range(0, 20) * 1ns);
    env.apb_vif.presetn = 1'b0;
    for (int port = 0; port < env.num_ports; port++) env.model.reset_regions(port, $time);
    env.ctrl_value = CTRL_RESET_VALUE;
    #(fy_urand_range(100, 400) * 1ns);
    env.apb_vif.presetn = 1'b1;
    #100ns;
  endtask

  // Requests left waiting in the ports and queues when the switch begins.
  task offer_traffic(int round);
    fy_axi_txn txn;
    for (int k = 0; k < 8; k++) begin
      env.read_block(k % env.num_ports, pool[(k + round) % pool.size()], txn, 6'(k), 0);
      env.write_block(env.writer((k + 1) % env.num_ports), block_addr(k % 2, 16 + k, 60 + round),
                      fy_random_data(), 6'(k), 0);
    end
  endtask

  virtual task body();
    string points[4] = '{"PHY request", "clock request", "SRX", "CMD write"};
    logic [31:0] status;
    int unsigned srx_before[NUM_CHANNELS];
    int unsigned sre_before;
    int unsigned rates_before;
    int unsigned inits_before;
    int sp;
    int target;
    int now_sp;
    bit seen;

    env.bringup();
    start_monitor();
    write_pool(52, 16, pool);
    for (int round = 0; round < 4; round++) begin
      current_sp(sp);
      target = (sp + 1 + $urandom % 2) % NUM_SP;
      // The reset left every MRW table empty, and the device model needs
      // the entry that names the target.
      env.reg_write(mrw_reg(target, 0), named_entry(target));
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        srx_before[ch] = srx_count(ch);
        env.phy[ch].ack_delay_cycles = 200;
      end
      sre_before = env.device[0].n_sre;
      rates_before = env.device[0].n_rate_changes;
      inits_before = env.device[0].n_init;
      offer_traffic(round);
      env.reg_write(REG_CMD, cmd_value(target));
      if (round < 3) begin
        wait_point(round, srx_before[0], seen);
        if (!seen) fy_tb_log::error("apb-reset-switch", {"no ", points[round], " within 200 us"});
      end
      fy_tb_log::info("apb-reset-switch", $sformatf(
                      "presetn low at the %s of a switch from SP%0d to SP%0d", points[round], sp,
                      target));
      apb_reset_pulse();
      wait_settled("apb-reset-switch", 200us, status);
      #10us;
      read_status(status);
      now_sp = int'(status[1:0]);
      if (round == 3 && now_sp == sp && env.device[0].n_sre == sre_before &&
          env.device[0].n_rate_changes == rates_before) begin
        fy_tb_log::info("apb-reset-switch", "switch dropped by the early reset");
      end else if (now_sp != target || env.device[0].n_rate_changes != rates_before + 1 ||
                   srx_count(0) != srx_before[0] + 1 || srx_count(1) != srx_before[1] + 1) begin
        fy_tb_log::error("apb-reset-switch", $sformatf(
                         "reset at the %s: STATUS %08h, %0d rate changes, %0d and %0d SRX, expected SP%0d, 1, 1 and 1",
                         points[round], status, env.device[0].n_rate_changes - rates_before,
                         srx_count(0) - srx_before[0], srx_count(1) - srx_before[1], target));
      end
      if (env.clk_vif.cur_sp !== 2'(now_sp)) begin
        fy_tb_log::error("apb-reset-switch", $sformatf("STATUS %08h with cclk at SP%0d", status,
                                                       env.clk_vif.cur_sp));
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) env.phy[ch].ack_delay_cycles = 4;

      // Admission again, and the data written before the reset
      env.set_ctrl(CTRL_REFRESH_EN | CTRL_INIT_EN | CTRL_ADMIT_EN);
      env.wait_all_idle();
      read_pool(pool, round + 1);
      if (env.device[0].n_init != inits_before || env.device[1].n_init != inits_before) begin
        fy_tb_log::error("apb-reset-switch", $sformatf(
                         "reset at the %s: the device was initialized again", points[round]));
      end
    end
    figure("apb-reset-switch", $sformatf("4 APB resets in switches, %0d blocks read back after each",
                                         pool.size()));
  endtask
endclass

// READS OF ONE ID TO ONE BLOCK
// Ports 1 and 2 write four blocks over and over, each block from one port
// only and every write with new data, so the data a read returns names the
// write it saw. Ports 0 and 3 read the blocks, always with ID 8 + block, and
// read and write other rows of the same banks with the same IDs, so the
// banks switch rows between the reads. For every reading port and block,
// the writes seen by its reads in AR order must never go back. Reads that
// overlap a write of their block in time, where either data is allowed, and
// pairs that saw different writes must both occur, or the test proves
// nothing.
class fy_test_same_id_reads extends fy_test;
  localparam int Blocks = 4;
  localparam int Rounds = 250;
  localparam int ReaderCount = 2;
  localparam int Readers[ReaderCount] = '{0, 3};

  logic [AXI_ADDR_W-1:0] addrs[Blocks];
  logic [AXI_DATA_W-1:0] versions[Blocks][$];
  fy_axi_txn writes[Blocks][$];
  fy_axi_txn reads[ReaderCount][Blocks][$];

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 1000;
  endfunction

  function int writer_of(int b);
    return (b < 2) ? 1 : 2;
  endfunction

  function int version_of(int b, logic [AXI_DATA_W-1:0] data);
    foreach (versions[b][k]) if (versions[b][k] === data) return k;
    return -1;
  endfunction

  function bit overlaps(int b, fy_axi_txn r);
    foreach (writes[b][k]) begin
      if (writes[b][k].t_addr < r.t_done && writes[b][k].t_done > r.t_addr) return 1;
    end
    return 0;
  endfunction

  task offer_write(int b);
    fy_axi_txn txn;
    txn = new();
    txn.write = 1;
    txn.id = 6'(b);
    txn.addr = addrs[b];
    txn.len = 0;
    txn.wdata.push_back(fy_random_data());
    txn.wstrb.push_back('1);
    versions[b].push_back(txn.wdata[0]);
    writes[b].push_back(txn);
    env.master[writer_of(b)].submit(txn);
  endtask

  task offer_read(int reader, int b);
    fy_axi_txn txn;
    txn = new();
    txn.write = 0;
    txn.id = 6'(8 + b);
    txn.addr = addrs[b];
    txn.len = 0;
    reads[reader][b].push_back(txn);
    env.master[Readers[reader]].submit(txn);
  endtask

  // Another row of the bank of block b, read and written with its ID.
  task offer_other_row(int reader, int b, int round);
    fy_axi_txn txn;
    logic [AXI_ADDR_W-1:0] addr;
    addr = addrs[b];
    addr[31:16] = 16'(80 + round % 5);
    txn = new();
    txn.write = (round % 2 == 1);
    txn.id = 6'(8 + b);
    txn.addr = addr;
    txn.len = AXI_LEN_W'(round % 4);
    if (txn.write) txn.fill_payload(0);
    env.master[Readers[reader]].submit(txn);
  endtask

  virtual task body();
    int version;
    int previous;
    int unsigned checked;
    int unsigned contested;
    int unsigned changes;

    env.bringup();
    for (int b = 0; b < Blocks; b++) begin
      addrs[b] = block_addr(b % 2, 4 * b + 1, 70);
      offer_write(b);
    end
    env.wait_all_idle();

    for (int round = 0; round < Rounds; round++) begin
      for (int b = 0; b < Blocks; b++) begin
        offer_write(b);
        for (int reader = 0; reader < ReaderCount; reader++) begin
          repeat (1 + $urandom % 2) offer_read(reader, b);
          if ($urandom % 3 == 0) offer_other_row(reader, b, round);
        end
      end
      #(fy_urand_range(10, 150) * 1ns);
      while (env.master[0].pending() > 40 || env.master[1].pending() > 40 ||
             env.master[2].pending() > 40 || env.master[3].pending() > 40) begin
        #100ns;
      end
    end
    env.wait_all_idle();

    checked = 0;
    contested = 0;
    changes = 0;
    for (int reader = 0; reader < ReaderCount; reader++) begin
      for (int b = 0; b < Blocks; b++) begin
        previous = -1;
        foreach (reads[reader][b][k]) begin
          fy_axi_txn r;
          r = reads[reader][b][k];
          if (r.rresp.size() != 1 || r.rresp[0] != RESP_OKAY) continue;
          version = version_of(b, r.rdata[0]);
          if (version < 0) begin
            fy_tb_log::error("same-id-reads", $sformatf(
                             "port %0d block %08h: read %0d returned data of no write", Readers[reader],
                             addrs[b], k));
            continue;
          end
          if (k > 0 && r.seq <= reads[reader][b][k-1].seq) begin
            fy_tb_log::error("same-id-reads", $sformatf(
                             "port %0d block %08h: reads %0d and %0d out of AR order",
                             Readers[reader], addrs[b], k - 1, k));
          end
          if (version < previous) begin
            fy_tb_log::error("same-id-reads", $sformatf(
                             "port %0d ID %0h block %08h: read %0d returned write %0d after an earlier read returned write %0d",
                             Readers[reader], 8 + b, addrs[b], k, version, previous));
          end
          if (previous >= 0 && version != previous) changes++;
          if (overlaps(b, r)) contested++;
          previous = version;
          checked++;
        end
      end
    end
    $display("%0t FIGURE same-id-reads: %0d reads compared, %0d overlapping a write, %0d pairs that saw different writes",
             $time, checked, contested, changes);
    if (contested < 100 || changes < 50) begin
      fy_tb_log::error("same-id-reads", $sformatf(
                       "only %0d reads overlapping a write and %0d changes", contested, changes));
    end
  endtask
endclass

// SPECIFICATION TEST SELECTION
function automatic fy_test fy_make_spec_test(string name, fy_tb_env env);
  fy_test_mrw_tables mrw_tables;
  fy_test_sr_commands sr_commands;
  fy_test_cmd_queue cmd_queue;
  fy_test_apb_reset_switch apb_reset_switch;
  fy_test_same_id_reads same_id_reads;
  case (name)
    "mrw-tables": begin
      mrw_tables = new(env);
      return mrw_tables;
    end
    "sr-commands": begin
      sr_commands = new(env);
      return sr_commands;
    end
    "cmd-queue": begin
      cmd_queue = new(env);
      return cmd_queue;
    end
    "apb-reset-switch": begin
      apb_reset_switch = new(env);
      return apb_reset_switch;
    end
    "same-id-reads": begin
      same_id_reads = new(env);
      return same_id_reads;
    end
    default: return fy_make_spec2_test(name, env);
  endcase
endfunction
