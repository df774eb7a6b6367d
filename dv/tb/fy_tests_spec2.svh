// COMMAND TRACE OF BOTH CHANNELS
// Both slots of every cycle that carries a command, sampled at the falling
// edge of cclk as fy_seq_watch does.
class fy_cmd_trace;
  typedef struct {
    longint cycle;
    phy_cmd_t row_cmd;
    phy_cmd_t col_cmd;
  } entry_t;

  fy_tb_env env;
  longint cycle[NUM_CHANNELS];
  entry_t entries[NUM_CHANNELS][$];

  function new(fy_tb_env env);
    this.env = env;
    foreach (cycle[ch]) cycle[ch] = 0;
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
    entry_t e;
    cycle[ch]++;
    e.cycle = cycle[ch];
    e.row_cmd = env.phy_vif[ch].cmd[0];
    e.col_cmd = env.phy_vif[ch].cmd[1];
    if (e.row_cmd.cmd != CMD_NOP || e.col_cmd.cmd != CMD_NOP) entries[ch].push_back(e);
  endfunction

  function int mark(int ch);
    return entries[ch].size();
  endfunction

  static function bit same_bank(phy_cmd_t c, int bg, int bank);
    return int'(c.bg) == bg && int'(c.bank) == bank;
  endfunction

  // Column command of one bank in entry k, with the row left out.
  function bit column_at(int ch, int k, int bg, int bank);
    phy_cmd_t c;
    c = entries[ch][k].col_cmd;
    return c.cmd inside {CMD_RD, CMD_WR} && same_bank(c, bg, bank);
  endfunction

  // Row-slot command that closes the bank in entry k.
  function bit close_at(int ch, int k, int bg, int bank);
    phy_cmd_t c;
    c = entries[ch][k].row_cmd;
    return c.cmd == CMD_PREAB || (c.cmd == CMD_PRE && same_bank(c, bg, bank));
  endfunction

  function bit refresh_at(int ch, int k, int bg, int bank);
    phy_cmd_t c;
    c = entries[ch][k].row_cmd;
    return c.cmd == CMD_REFAB || (c.cmd == CMD_REFPB && same_bank(c, bg, bank));
  endfunction
endclass

// Frame of the second set of directed specification tests.
class fy_test_spec2 extends fy_test_spec;
  localparam int HitCapShift = 8;

  fy_cmd_trace trace;

  function new(fy_tb_env env);
    super.new(env);
    trace = new(env);
  endfunction

  // Block of one bank and row on a channel at column col, 0 to 63.
  static function logic [AXI_ADDR_W-1:0] bank_block(int ch, int bg, int bank, int row, int col);
    logic [AXI_ADDR_W-1:0] addr;
    addr = '0;
    addr[8] = 1'(ch);
    addr[7:6] = 2'(bg);
    addr[15:14] = 2'(bank);
    addr[31:16] = 16'(row);
    addr[5] = 1'(col);
    addr[13:9] = 5'(col >> 1);
    return addr;
  endfunction

  task wait_phy_cycles(int unsigned n);
    repeat (n) @(posedge env.phy_vif[0].clk);
  endtask
endclass

// ROW CLOSED AFTER IDLE_CLOSE
// Interface specification, Registers (PAGE.IDLE_CLOSE, cycles, zero never).
// One block is written to a bank and nothing else reaches the channel. With
// IDLE_CLOSE at n the bank must be closed (PRE of the bank or PREAB) between
// n - 2 and n + 8 cycles after its column command, which leaves the
// scheduler's two pipeline stages and the register crossing some room both
// ways. A close that a refresh of the bank follows within tRP plus four
// cycles belongs to the refresh and is not counted. With IDLE_CLOSE at zero
// the bank must stay open for 400 cycles, refreshes aside. PD_IDLE and
// SR_IDLE keep their reset value of zero, so power-down closes nothing.
class fy_test_idle_close extends fy_test_spec2;
  localparam int Early = 2;
  localparam int Late = 8;
  localparam int HoldCycles = 400;
  localparam int TrialsPerValue = 6;
  localparam int ValueCount = 4;
  localparam int Values[ValueCount] = '{0, 24, 60, 200};

  logic [AXI_ADDR_W-1:0] written[$];
  int unsigned trials;
  int unsigned timed;
  int unsigned refreshed;
  longint gap_min;
  longint gap_max;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 8;
    trials = 0;
    timed = 0;
    refreshed = 0;
    gap_min = -1;
    gap_max = -1;
  endfunction

  // The bank's column command, then its first close or refresh.
  task one_trial(int idle_close, int round);
    logic [AXI_ADDR_W-1:0] addr;
    int ch;
    int bg;
    int bank;
    int from;
    int column;
    int close;
    longint gap;
    longint refresh_gap;
    int unsigned wait_for;

    ch = round % NUM_CHANNELS;
    bg = $urandom % 4;
    bank = $urandom % 4;
    addr = bank_block(ch, bg, bank, 100 + round, $urandom % 64);
    env.wait_all_idle();
    wait_phy_cycles(300);
    from = trace.mark(ch);
    env.write_block(env.writer(round % env.num_ports), addr, fy_random_data(), 6'(round));
    written.push_back(addr);
    wait_for = (idle_close == 0) ? HoldCycles : idle_close;
    wait_phy_cycles(wait_for + Late + 60);

    column = -1;
    for (int k = from; k < trace.entries[ch].size(); k++) begin
      if (trace.column_at(ch, k, bg, bank)) column = k;
    end
    if (column < 0) begin
      fy_tb_log::error("idle-close", $sformatf(
                       "round %0d: no column command of channel %0d bank %0d.%0d", round, ch, bg,
                       bank));
      return;
    end
    close = -1;
    for (int k = column + 1; k < trace.entries[ch].size() && close < 0; k++) begin
      if (trace.close_at(ch, k, bg, bank)) close = k;
    end
    trials++;
    if (close < 0) begin
      if (idle_close != 0) begin
        fy_tb_log::error("idle-close", $sformatf(
                         "round %0d IDLE_CLOSE %0d: channel %0d bank %0d.%0d still open %0d cycles after its column command",
                         round, idle_close, ch, bg, bank,
                         trace.cycle[ch] - trace.entries[ch][column].cycle));
      end
      return;
    end
    gap = trace.entries[ch][close].cycle - trace.entries[ch][column].cycle;

    // A close for a refresh of the bank
    for (int k = close + 1; k < trace.entries[ch].size(); k++) begin
      refresh_gap = trace.entries[ch][k].cycle - trace.entries[ch][close].cycle;
      if (refresh_gap > longint'(env.dev_cfg.timing[0].t_rp) + 4) break;
      if (trace.refresh_at(ch, k, bg, bank)) begin
        refreshed++;
        return;
      end
    end

    if (idle_close == 0) begin
      if (gap <= longint'(HoldCycles)) begin
        fy_tb_log::error("idle-close", $sformatf(
                         "round %0d IDLE_CLOSE 0: channel %0d bank %0d.%0d closed %0d cycles after its column command with no refresh",
                         round, ch, bg, bank, gap));
      end
      return;
    end
    timed++;
    if (gap_min < 0 || gap - longint'(idle_close) < gap_min) gap_min = gap - longint'(idle_close);
    if (gap - longint'(idle_close) > gap_max) gap_max = gap - longint'(idle_close);
    if (gap < longint'(idle_close - Early) || gap > longint'(idle_close + Late)) begin
      fy_tb_log::error("idle-close", $sformatf(
                       "round %0d IDLE_CLOSE %0d: channel %0d bank %0d.%0d closed %0d cycles after its column command",
                       round, idle_close, ch, bg, bank, gap));
    end
  endtask

  virtual task body();
    logic [31:0] page;
    int round;
    env.bringup();
    trace.run();
    round = 0;
    for (int v = 0; v < ValueCount; v++) begin
      env.reg_read(REG_PAGE, page);
      env.reg_write(REG_PAGE, {page[31:8], 8'(Values[v])});
      #1us;
      for (int t = 0; t < TrialsPerValue; t++) begin
        one_trial(Values[v], round);
        round++;
      end
    end
    foreach (written[r]) begin
      fy_axi_txn txn;
      env.read_block(r % env.num_ports, written[r], txn);
    end
    figure("idle-close", $sformatf(
           "%0d trials, %0d timed closes at %0d to %0d cycles from IDLE_CLOSE, %0d closes for a refresh",
           trials, timed, gap_min, gap_max, refreshed));
    if (timed < (ValueCount - 1) * TrialsPerValue / 2) begin
      fy_tb_log::error("idle-close", $sformatf("only %0d closes timed", timed));
    end
  endtask
endclass

// ROW-HIT STREAK CAP PER PORT
// Interface specification, Registers (QOS_WEIGHT.HIT_CAP, row hits in a
// streak) and Quality of service. Port 0 offers 48 reads of row A of one
// bank at once, and once its hits are running port 1 offers one read of
// row B of the same bank. From the AR handshake of that miss, port 0 must
// get at most HIT_CAP + 8 more column commands before the bank is closed
// for the miss: the miss takes some cycles to cross into the controller and
// be admitted, and we allow 16 cycles of that at one hit per tCCD_L. In the
// control rounds port 0 has HIT_CAP 63 and port 1 HIT_CAP 1, and more than
// 16 hits must come after the miss, or the stimulus never put hits ahead of
// it. Rounds whose close a refresh of the bank follows are not counted.
class fy_test_hit_cap extends fy_test_spec2;
  localparam int Hits = 48;
  localparam int Slack = 8;
  localparam int Channel = 0;
  localparam int Bg = 1;
  localparam int Bank = 2;
  localparam int RowHit = 200;
  localparam int RowMiss = 201;
  localparam int RoundCount = 8;
  localparam int Caps[RoundCount] = '{1, 63, 2, 4, 63, 3, 2, 1};
  localparam int ControlCap = 63;
  localparam int ControlFloor = 16;

  int unsigned counted;
  int unsigned controls;
  int unsigned refreshed;
  string results;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 200;
    counted = 0;
    controls = 0;
    refreshed = 0;
    results = "";
  endfunction

  task set_caps(int cap0, int cap1);
    env.reg_write(port_reg(0, REG_QOS_WEIGHT), 32'((cap0 << HitCapShift) | 1));
    env.reg_write(port_reg(1, REG_QOS_WEIGHT), 32'((cap1 << HitCapShift) | 1));
  endtask

  task one_round(int round, int cap);
    fy_axi_txn txn;
    fy_axi_txn miss;
    int from;
    int hits;
    int close;
    longint refresh_gap;
    longint miss_cycle;

    set_caps(cap, (cap == ControlCap) ? 1 : ControlCap);
    #1us;
    env.read_block(0, bank_block(Channel, Bg, Bank, RowHit, 0), txn, 6'h10);
    for (int k = 0; k < Hits; k++) begin
      fy_axi_txn hit;
      hit = new();
      hit.write = 0;
      hit.id = 6'(k % 4);
      hit.addr = bank_block(Channel, Bg, Bank, RowHit, (k + round) % 64);
      hit.len = 0;
      env.master[0].submit(hit);
    end
    #40ns;
    miss = new();
    miss.write = 0;
    miss.id = 6'h20;
    miss.addr = bank_block(Channel, Bg, Bank, RowMiss, round % 64);
    miss.len = 0;
    env.master[1].submit(miss);
    wait (miss.addr_done);
    miss_cycle = trace.cycle[Channel];
    from = trace.mark(Channel);
    env.wait_all_idle();

    hits = 0;
    close = -1;
    for (int k = from; k < trace.entries[Channel].size() && close < 0; k++) begin
      if (trace.entries[Channel][k].cycle <= miss_cycle) continue;
      if (trace.close_at(Channel, k, Bg, Bank)) close = k;
      else if (trace.column_at(Channel, k, Bg, Bank)) hits++;
    end
    if (close < 0) begin
      fy_tb_log::error("hit-cap", $sformatf(
                       "round %0d: the bank was never closed for the read of row %0d", round,
                       RowMiss));
      return;
    end
    for (int k = close + 1; k < trace.entries[Channel].size(); k++) begin
      refresh_gap = trace.entries[Channel][k].cycle - trace.entries[Channel][close].cycle;
      if (refresh_gap > longint'(env.dev_cfg.timing[0].t_rp) + 4) break;
      if (trace.refresh_at(Channel, k, Bg, Bank)) begin
        refreshed++;
        return;
      end
    end
    results = {results, $sformatf(" %0d:%0d", cap, hits)};
    if (cap == ControlCap) begin
      controls++;
      if (hits <= ControlFloor) begin
        fy_tb_log::error("hit-cap", $sformatf(
                         "round %0d: only %0d hits after the miss with HIT_CAP 63, the stimulus puts no streak ahead of it",
                         round, hits));
      end
    end else begin
      counted++;
      if (hits > cap + Slack) begin
        fy_tb_log::error("hit-cap", $sformatf(
                         "round %0d: %0d row hits of port 0 after the AR of a miss of port 1 with HIT_CAP %0d",
                         round, hits, cap));
      end
    end
  endtask

  virtual task body();
    fy_axi_txn txn;
    env.bringup();
    trace.run();
    env.write_block(1, bank_block(Channel, Bg, Bank, RowMiss, 0), fy_random_data(), 6'h20);
    for (int k = 0; k < 64; k++) begin
      env.write_block(0, bank_block(Channel, Bg, Bank, RowHit, k), fy_random_data(), 6'h10);
    end
    for (int k = 1; k < RoundCount; k++) begin
      env.write_block(1, bank_block(Channel, Bg, Bank, RowMiss, k), fy_random_data(), 6'h20);
    end
    for (int round = 0; round < RoundCount; round++) one_round(round, Caps[round]);
    figure("hit-cap", $sformatf(
           "%0d capped and %0d control rounds, %0d dropped for a refresh, HIT_CAP:hits after the miss%s",
           counted, controls, refreshed, results));
    if (counted < 4 || controls < 1) begin
      fy_tb_log::error("hit-cap", $sformatf("only %0d capped and %0d control rounds counted", counted,
                                            controls));
    end
  endtask
endclass

// ERROR FLOOR AND CONTROLLER RESET
// Interface specification, Error policy, and Frequency switch with Resets of
// one domain. At SP2 with AUTO_STEP_DOWN set, ERRCFG_THRESH 1 and a window of
// 2,000 cycles, reads whose first RD fails on channel 0 are injected until
// STATUS.ERR_AT_FLOOR is set. From the last error of that burst one error is
// injected every 1.1 windows, so no window holds more than the threshold,
// and ERR_AT_FLOOR must be clear two windows and 3 us after that last error
// and stay clear for five more windows. A switch to SP1 whose MRW table
// before the clock change cannot pass the settle bound then sets
// STATUS.SWITCH_REFUSED. A controller reset must clear it and both ERR_TOTAL
// registers, which the bench first finds nonzero or set.
class fy_test_err_floor extends fy_test_spec2;
  localparam logic [31:0] STATUS_SWITCH_REFUSED = 32'h400;
  localparam int Window = 2000;
  localparam int Thresh = 1;
  localparam int Trickle = 5;

  logic [AXI_ADDR_W-1:0] blocks[NUM_CHANNELS][$];
  int unsigned reads_issued;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 8;
    reads_issued = 0;
  endfunction

  task inject(int ch);
    error_read(ch, reads_issued, blocks[ch][reads_issued%blocks[ch].size()]);
    reads_issued++;
  endtask

  // cclk runs at 80 MHz at SP2
  function time window_time();
    return Window * 12.5ns;
  endfunction

  task floor_clear_run();
    logic [31:0] status;
    int unsigned burst;
    time last_error;
    time started;

    burst = 0;
    status = 0;
    while ((status & STATUS_ERR_AT_FLOOR) == 0 && burst < 40) begin
      inject(0);
      burst++;
      read_status(status);
    end
    if ((status & STATUS_ERR_AT_FLOOR) == 0) begin
      poll_reg(REG_STATUS, STATUS_ERR_AT_FLOOR, STATUS_ERR_AT_FLOOR, 2 * window_time() + 3us,
               status);
    end
    if ((status & STATUS_ERR_AT_FLOOR) == 0) begin
      fy_tb_log::error("err-floor", $sformatf(
                       "STATUS %08h without ERR_AT_FLOOR after %0d errors at SP2", status, burst));
      return;
    end
    last_error = $time;

    for (int k = 0; k < Trickle + 2; k++) begin
      started = $time;
      #(window_time() * 11 / 10);
      inject(0);
      read_status(status);
      if ($time - last_error > 2 * window_time() + 3us && (status & STATUS_ERR_AT_FLOOR) != 0) begin
        fy_tb_log::error("err-floor", $sformatf(
                         "STATUS %08h with ERR_AT_FLOOR %0t after the burst, one error every 1.1 windows since, THRESH %0d",
                         status, $time - last_error, Thresh));
      end
    end
    figure("err-floor", $sformatf(
           "ERR_AT_FLOOR set after %0d errors in a burst, clear under %0d windows of one error each",
           burst, Trickle));
  endtask

  task refused_switch();
    logic [31:0] status;
    for (int k = 0; k < MrwEntries; k++) begin
      env.reg_write(mrw_reg(1, k), (k == 0) ? mrw_word(1, 0, 255, 1, env.dev_cfg.fsp_mr_addr) :
                    mrw_word(1, 0, 255, k, 'h20 + k));
    end
    env.reg_write(REG_CMD, cmd_value(1));
    poll_reg(REG_STATUS, STATUS_SWITCH_REFUSED, STATUS_SWITCH_REFUSED, 20us, status);
    if ((status & STATUS_SWITCH_REFUSED) == 0) begin
      fy_tb_log::error("err-floor", $sformatf(
                       "STATUS %08h without SWITCH_REFUSED after a switch to SP1 with eight MRW delays of 255",
                       status));
    end
    wait_settled("err-floor", 20us, status);
  endtask

  task controller_reset();
    logic [31:0] status;
    logic [31:0] total[NUM_CHANNELS];
    env.reg_read(REG_ERR_TOTAL0, total[0]);
    env.reg_read(REG_ERR_TOTAL1, total[1]);
    read_status(status);
    if (total[0] == 0 || total[1] == 0 || (status & STATUS_SWITCH_REFUSED) == 0) begin
      fy_tb_log::error("err-floor", $sformatf(
                       "before the controller reset: ERR_TOTAL %0d and %0d, STATUS %08h, expected both totals nonzero and SWITCH_REFUSED",
                       total[0], total[1], status));
    end
    env.wait_all_idle();
    env.ctrl_reset_assert();
    #300ns;
    env.rst_vif.cresetn = 1'b1;
    #1us;
    wait_settled("err-floor", 300us, status);
    env.reg_read(REG_ERR_TOTAL0, total[0]);
    env.reg_read(REG_ERR_TOTAL1, total[1]);
    if (total[0] != 0 || total[1] != 0 || (status & STATUS_SWITCH_REFUSED) != 0) begin
      fy_tb_log::error("err-floor", $sformatf(
                       "after the controller reset: ERR_TOTAL %0d and %0d, STATUS %08h, expected zero totals and no SWITCH_REFUSED",
                       total[0], total[1], status));
    end
    figure("err-floor", $sformatf(
           "after the controller reset: ERR_TOTAL %0d and %0d, STATUS %08h", total[0], total[1],
           status));
  endtask

  virtual task body();
    env.bringup();
    start_monitor();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int k = 0; k < 8; k++) begin
        blocks[ch].push_back(block_addr(ch, 3 * k, 16));
        env.write_block(env.writer(k % env.num_ports), blocks[ch][k], fy_random_data(), 6'(k));
      end
    end
    switch_to(2);
    env.reg_write(REG_ERR_WINDOW, Window);
    env.reg_write(REG_ERR_THRESH, Thresh);
    env.set_ctrl(env.ctrl_value | CTRL_AUTO_STEP_DOWN);
    #1us;
    floor_clear_run();
    inject(1);
    refused_switch();
    controller_reset();
  endtask
endclass

// INTERRUPT LINE AND W1C
// Interface specification, Registers (INT_STATUS, INT_ENABLE). Every status
// bit is raised by its own event: INIT_DONE by initialization, SWITCH_DONE
// by a switch, CMD_REFUSED by a switch command to SP 3, STEP_DOWN by one
// read error over ERRCFG_THRESH 0 with AUTO_STEP_DOWN clear, one window of
// 2,000 cycles after the last error, and
// SWITCH_REFUSED by a switch to the next set point whose MRW table cannot
// pass the settle bound. Under 40 random INT_ENABLE values irq_o must equal the OR of the
// enabled status bits, and a W1C write must clear exactly the bits written
// with 1. Between the steps the cheap events are raised again. The case of
// an event that meets the clear of its bit is not reached here, because
// its pclk cycle cannot be told from the ports.
class fy_test_int_irq extends fy_test_spec2;
  localparam logic [31:0] INT_SWITCH_REFUSED = 32'h10;
  localparam logic [31:0] IntAll = 32'h1F;
  localparam int Steps = 40;

  logic [AXI_ADDR_W-1:0] blocks[$];
  int unsigned reads_issued;
  int unsigned irq_high;
  int unsigned irq_low;
  fy_axi_txn last_read;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 8;
    reads_issued = 0;
    irq_high = 0;
    irq_low = 0;
  endfunction

  task check_line(string when);
    logic [31:0] status;
    logic [31:0] enable;
    logic expected;
    #200ns;
    env.reg_read(REG_INT_STATUS, status);
    env.reg_read(REG_INT_ENABLE, enable);
    expected = |(status & enable & IntAll);
    if (expected) irq_high++;
    else irq_low++;
    if (env.apb_vif.irq !== expected) begin
      fy_tb_log::error("int-irq", $sformatf(
                       "%s: irq_o %b with INT_STATUS %08h and INT_ENABLE %08h", when,
                       env.apb_vif.irq, status, enable));
    end
  endtask

  task show_status(string when);
    logic [31:0] status;
    logic [31:0] int_status;
    read_status(status);
    env.reg_read(REG_INT_STATUS, int_status);
    fy_tb_log::info("int-irq", $sformatf("%s: STATUS %08h, INT_STATUS %08h, PHY errors %0d", when,
                                         status, int_status, env.phy[0].n_errors));
  endtask

  task refused_cmd();
    env.reg_write(REG_CMD, cmd_value(3));
    wait_cmd_free("int-irq");
    expect_int("int-irq", INT_CMD_REFUSED, 1, "switch command to SP 3");
  endtask

  // One event per window, so the error waits for a window with none
  task step_down_event();
    int sp;
    current_sp(sp);
    #(2000.0 * CclkPeriodNs[sp] * 1ns + 1us);
    env.phy[0].inject_error(1);
    env.read_block(reads_issued % env.num_ports, blocks[reads_issued%blocks.size()],
                   last_read);
    reads_issued++;
    show_status("after an error read");
    expect_int("int-irq", INT_STEP_DOWN, 1, "one error over ERRCFG_THRESH 0");
  endtask

  // The target is never the active set point, which would copy no table
  task refused_switch();
    int sp;
    int target;
    current_sp(sp);
    target = (sp + 1) % NUM_SP;
    for (int k = 0; k < MrwEntries; k++) begin
      env.reg_write(mrw_reg(target, k), (k == 0) ?
                    mrw_word(1, 0, 255, target, env.dev_cfg.fsp_mr_addr) :
                    mrw_word(1, 0, 255, k, 'h20 + k));
    end
    env.reg_write(REG_CMD, cmd_value(target));
    expect_int("int-irq", INT_SWITCH_REFUSED, 1, "switch past the settle bound");
  endtask

  virtual task body();
    logic [31:0] status;
    logic [31:0] prior;
    logic [31:0] clear;
    logic [31:0] enable;
    int sp;
    env.bringup();
    start_monitor();
    for (int k = 0; k < 8; k++) begin
      blocks.push_back(block_addr(0, 3 * k, 16));
      env.write_block(env.writer(k % env.num_ports), blocks[k], fy_random_data(), 6'(k));
    end
    check_line("after initialization, INT_ENABLE 0");
    expect_int("int-irq", INT_INIT_DONE, 1, "after initialization");
    show_status("after initialization");

    // Every event once
    current_sp(sp);
    switch_to((sp + 1) % 3);
    expect_int("int-irq", INT_SWITCH_DONE, 1, "after a switch");
    show_status("after the switch");
    env.reg_write(REG_ERR_WINDOW, 2000);
    env.reg_write(REG_ERR_THRESH, 0);
    show_status("after the error window writes");
    step_down_event();
    refused_cmd();
    refused_switch();
    env.reg_read(REG_INT_STATUS, status);
    if ((status & IntAll) != IntAll) begin
      fy_tb_log::error("int-irq", $sformatf("INT_STATUS %08h after one event of every bit",
                                            status));
    end

    // Enable masks and W1C
    for (int step = 0; step < Steps; step++) begin
      enable = 32'($urandom);
      env.reg_write(REG_INT_ENABLE, enable);
      check_line($sformatf("step %0d, INT_ENABLE written %08h", step, enable));
      if (step % 2 == 1) begin
        env.reg_read(REG_INT_STATUS, prior);
        clear = 32'($urandom) & IntAll;
        clear_int(clear);
        #100ns;
        env.reg_read(REG_INT_STATUS, status);
        if ((status & IntAll) != (prior & ~clear & IntAll)) begin
          fy_tb_log::error("int-irq", $sformatf(
                           "step %0d: INT_STATUS %08h after writing %08h to %08h", step, status,
                           clear, prior));
        end
        check_line($sformatf("step %0d, after clearing %08h", step, clear));
      end
      if (step % 8 == 3) refused_cmd();
      if (step % 8 == 7) step_down_event();
      if (step % 8 == 3 || step % 8 == 7) check_line($sformatf("step %0d, after an event", step));
    end
    foreach (blocks[k]) env.read_block(k % env.num_ports, blocks[k], last_read);
    figure("int-irq", $sformatf("irq_o compared %0d times high and %0d times low", irq_high,
                                irq_low));
    if (irq_high < 10 || irq_low < 5) begin
      fy_tb_log::error("int-irq", $sformatf("irq_o compared only %0d times high and %0d low",
                                            irq_high, irq_low));
    end
  endtask
endclass

// QOS RATE CHANGED UNDER TRAFFIC
// Interface specification, Quality of service (a change of a QoS register
// takes effect one cycle after it reaches the controller clock). The traffic
// of top-isolation runs with port 3 at QOS_RATE 0x0010 (6.25%) for one
// 10,000-cycle window. Its rate is then written to 0x0040 (25%) and, after
// 1,000 cycles for the APB write and the crossing, every one of three
// windows must give it at least 0.95 of the new share, as the isolation
// target requires. The window before the change must stay below that, or
// the change would not show.
class fy_test_qos_change extends fy_test_isolation;
  localparam int WindowsAfter = 3;
  localparam longint Settle = 1000;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 5000;
  endfunction

  virtual task body();
    longint from_cycle;
    int unsigned prior;
    int unsigned count;
    int unsigned lowest;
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
    set_port_reg(3, REG_QOS_RATE, 32'h0010);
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
    wait_cycles(window);
    prior = mon.count_tagged(from_cycle, from_cycle + window);

    set_port_reg(3, REG_QOS_RATE, 32'h0040);
    wait_cycles(Settle);
    from_cycle = mon.cycle();
    wait_cycles(window * WindowsAfter);
    lowest = '1;
    text = "";
    for (int w = 0; w < WindowsAfter; w++) begin
      count = mon.count_tagged(from_cycle + w * window, from_cycle + (w + 1) * window);
      text = {text, $sformatf(" %0d", count)};
      if (count < lowest) lowest = count;
    end
    figure("qos-change", $sformatf(
           "port 3 admissions per %0d-cycle window: %0d at QOS_RATE 0x0010, then%s at 0x0040, lowest %0.4f of the new share %0.0f (target %0.2f)",
           window, prior, text, real'(lowest) / (share * real'(window)), share * real'(window),
           floor_fraction));
    expect_at_least("qos-change", "lowest window share of port 3 after the change",
                    real'(lowest) / (share * real'(window)), floor_fraction);
    if (real'(prior) >= floor_fraction * share * real'(window)) begin
      fy_tb_log::error("qos-change", $sformatf(
                       "port 3 got %0d admissions at QOS_RATE 0x0010, already the share of 0x0040",
                       prior));
    end
    end_streams();
  endtask
endclass

// SECOND SPECIFICATION TEST SELECTION
function automatic fy_test fy_make_spec2_test(string name, fy_tb_env env);
  fy_test_idle_close idle_close;
  fy_test_hit_cap hit_cap;
  fy_test_err_floor err_floor;
  fy_test_int_irq int_irq;
  fy_test_qos_change qos_change;
  case (name)
    "idle-close": begin
      idle_close = new(env);
      return idle_close;
    end
    "hit-cap": begin
      hit_cap = new(env);
      return hit_cap;
    end
    "err-floor": begin
      err_floor = new(env);
      return err_floor;
    end
    "int-irq": begin
      int_irq = new(env);
      return int_irq;
    end
    "qos-change": begin
      qos_change = new(env);
      return qos_change;
    end
    default: return fy_make_sr_wake_test(name, env);
  endcase
endfunction
