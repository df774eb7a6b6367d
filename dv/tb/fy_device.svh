class fy_device;

  typedef struct {
    longint cycle;
    string  rule;
    string  text;
  } violation_t;

  typedef struct {
    longint       due;   // cycle in which rd_valid is seen
    logic [255:0] data;
    dram_addr_t   addr;
  } read_burst_t;

  localparam longint Never = -(longint'(1) <<< 40);
  localparam int unsigned NumBg = 1 << BG_W;

  string name;
  virtual fy_phy_if vif;
  virtual fy_clk_if cvif;
  fy_dev_cfg cfg;

  // RESULTS
  longint cycle = 0;  // cclk edges seen, the cycle being checked
  int unsigned violations = 0;
  int unsigned rule_count[string];
  violation_t log[$];
  event edge_done;  // after every edge, once its commands are applied

  // COMMAND COUNTS
  int unsigned n_act = 0;
  int unsigned n_rd = 0;
  int unsigned n_wr = 0;
  int unsigned n_pre = 0;
  int unsigned n_preab = 0;
  int unsigned n_refpb = 0;
  int unsigned n_refab = 0;
  int unsigned n_ref = 0;  // REFpb and REFab
  int unsigned n_mrw = 0;
  int unsigned n_pde = 0;
  int unsigned n_pdx = 0;
  int unsigned n_sre = 0;
  int unsigned n_srx = 0;
  int unsigned n_init = 0;
  int unsigned n_rate_changes = 0;
  int unsigned n_clock_stops = 0;
  int unsigned n_time_checks = 0;  // rules checked across a segment boundary

  // UTILIZATION
  longint unsigned n_col = 0;  // column commands since time zero
  longint unsigned cycles_at_sp[NUM_SP];
  longint unsigned col_at_sp[NUM_SP];
  longint col_cycles[$];  // cycle of every column command, ascending

  // DEVICE STATE
  bit initialized = 1'b0;
  bit controller_in_reset = 1'b0;  // from controller_reset() to the next INIT
  bit power_down = 1'b0;
  bit self_refresh = 1'b0;
  bit bank_open[NUM_BANKS];
  logic [ROW_W-1:0] open_row[NUM_BANKS];
  logic [255:0] store[dram_addr_t];
  read_burst_t rd_pipe[$];  // bursts the PHY has still to return

  // SET POINT
  // The device runs at dev_sp. An MRW to cfg.fsp_mr_addr with data 0, 1 or 2
  // names the set point the device is prepared for (prepared_sp), and any other
  // data is an fsp_value violation. When a clock generator rate change completes
  // (clk_ack rising with clk_stop low), dev_sp takes prepared_sp. The first rate
  // change after an INIT reset is the exception: the device then takes the rate
  // it is clocked at, and prepared_sp follows it. Every command, SRX included,
  // issued while dev_sp differs from the set point cclk runs at (cur_sp) is a
  // wrong_sp violation, reported once per rate change. The tXSR check in absolute
  // time uses tXSR and the period of dev_sp.
  logic [SP_W-1:0] dev_sp;
  logic [SP_W-1:0] prepared_sp;
  bit follow_clock = 1'b0;
  bit wrong_sp_reported = 1'b0;

  // WRITE DATA
  bit wr_due = 1'b0;
  dram_addr_t wr_addr;

  // COMMAND HISTORY
  longint act_at[NUM_BANKS];
  longint pre_at[NUM_BANKS];
  longint rd_at[NUM_BANKS];
  longint wr_at[NUM_BANKS];
  longint refpb_at[NUM_BANKS];
  longint col_at_bg[NumBg];
  longint faw_window[$];  // last four ACT cycles
  longint last_act;
  longint last_rd;
  longint last_wr;
  longint last_pre;
  longint last_preab;
  longint last_refpb;
  longint last_refab;
  longint last_mrw;
  longint last_pde;
  longint last_pdx;
  longint last_sre;
  longint last_srx;
  realtime srx_time;

  // REFRESH DEADLINE
  bit refresh_armed = 1'b0;
  real refresh_used[NUM_BANKS];  // share of the limit used since the last refresh
  bit refresh_late[NUM_BANKS];
  bit edge_seen = 1'b0;
  realtime last_edge_time;
  logic [SP_W-1:0] last_edge_sp;
  bit last_edge_sr = 1'b0;

  // CLOCK SEGMENTS
  // A rule whose first command lies before the current segment is checked in
  // absolute time, against its value at the set point of that command, because
  // its cycles were not all counted at one rate.
  longint segment_start = 0;  // first cycle after a set-point change or a clock stop
  realtime cmd_time[longint];  // edge time of every cycle with a command
  logic [SP_W-1:0] cmd_sp[longint];

  // REFRESH OWED
  // Refreshes due since the REFab of initialization, in REFpb units and in
  // absolute time outside self-refresh, less those issued. A REFab counts as
  // a round of sixteen, and the count never goes below the pull-in limit
  // because the credit of the block cannot.
  real refresh_owed = 0.0;
  real refresh_owed_max = 0.0;
  bit refresh_overdue = 1'b0;

  // REFRESH IN A SWITCH
  // A switch has settled its credit by its PREAB, and from then until
  // admission opens a refresh may only be one at the postpone limit. A PREAB
  // or SRX opens the window and an ACT, RD, WR or PDE closes it, because a
  // PREAB before power-down is followed by legal pulled-in refreshes. The
  // lowest count owed at a refresh in the window is judged at the next MRW,
  // and at SRE once an MRW has been seen, so only refreshes that sit among
  // the MRW entries of a switch are flagged.
  bit switch_window = 1'b0;
  bit switch_mrw_seen = 1'b0;
  real switch_refresh_owed;
  longint switch_refresh_at = Never;

  // CYCLE CONTEXT
  timing_t tm;
  logic [SP_W-1:0] cur_sp;
  string cmd_text;

  function new(string name, virtual fy_phy_if vif, virtual fy_clk_if cvif, fy_dev_cfg cfg);
    this.name = name;
    this.vif  = vif;
    this.cvif = cvif;
    this.cfg  = cfg;
    for (int sp = 0; sp < NUM_SP; sp++) begin
      cycles_at_sp[sp] = 0;
      col_at_sp[sp] = 0;
    end
    clear_state();
  endfunction

  // MAIN LOOP
  task run();
    fork
      watch_clock();
    join_none

    // The first edge is where the controller flops take their reset, because
    // an asynchronous reset that starts low in simulation has no falling edge
    // to clear them earlier. The bench holds the reset across it, so commands
    // and requests are taken from the next edge on.
    @(posedge vif.clk);
    forever begin
      @(posedge vif.clk);
      step();
      ->edge_done;
    end
  endtask

  // Power-up state, also the state an INIT leaves.
  function void clear_state();
    store.delete();
    rd_pipe.delete();
    faw_window.delete();
    power_down = 1'b0;
    self_refresh = 1'b0;
    wr_due = 1'b0;
    refresh_armed = 1'b0;
    refresh_overdue = 1'b0;
    switch_window = 1'b0;
    switch_refresh_at = Never;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open[b] = 1'b0;
      open_row[b] = '0;
      act_at[b] = Never;
      pre_at[b] = Never;
      rd_at[b] = Never;
      wr_at[b] = Never;
      refpb_at[b] = Never;
      refresh_used[b] = 0.0;
      refresh_late[b] = 1'b0;
    end
    for (int g = 0; g < NumBg; g++) begin
      col_at_bg[g] = Never;
    end
    last_act = Never;
    last_rd = Never;
    last_wr = Never;
    last_pre = Never;
    last_preab = Never;
    last_refpb = Never;
    last_refab = Never;
    last_mrw = Never;
    last_pde = Never;
    last_pdx = Never;
    last_sre = Never;
    last_srx = Never;
    srx_time = 0;
    cmd_time.delete();
    cmd_sp.delete();
  endfunction

  // PHY INIT
  // Called by the PHY model when it acknowledges an INIT request.
  function void init_reset();
    clear_state();
    initialized = 1'b1;
    controller_in_reset = 1'b0;
    dev_sp = cvif.cur_sp;
    prepared_sp = cvif.cur_sp;
    follow_clock = 1'b1;
    wrong_sp_reported = 1'b0;
    n_init++;
  endfunction

  // The controller is being reset, so the device will be initialized again.
  // Until the next INIT, refresh deadlines stop, write data cut off by the
  // reset is not missed, and a PHY request may fall before its acknowledge.
  // Bursts not yet returned are dropped.
  function void controller_reset();
    controller_in_reset = 1'b1;
    refresh_armed = 1'b0;
    rd_pipe.delete();
  endfunction

  // VIOLATIONS
  function void flag(string rule, string text);
    violation_t v;
    v.cycle = cycle;
    v.rule  = rule;
    v.text  = text;
    log.push_back(v);
    violations++;
    if (rule_count.exists(rule)) begin
      rule_count[rule]++;
    end else begin
      rule_count[rule] = 1;
    end
    $error("%s cycle %0d %s: %s %s", name, cycle, cmd_text, rule, text);
  endfunction

  function int unsigned count(string rule);
    return rule_count.exists(rule) ? rule_count[rule] : 0;
  endfunction

  // A rule "A to B, t": B is issued t or more cycles after A, and 0 acts as 1.
  // The parameter is named when the rule name is not its own.
  function void need(string rule, longint since, logic [TIMER_W-1:0] t, string param = "");
    longint gap = cycle - since;
    longint limit = (t == 0) ? 1 : longint'(t);
    if (since != Never && since < segment_start) begin
      need_time(rule, since, (param == "") ? rule : param);
    end else if (gap < limit) begin
      flag(rule, $sformatf("after %0d of %0d cycles", gap, limit));
    end
  endfunction

  // The same rule across a segment boundary, in ps with 1 ps of rounding slack.
  function void need_time(string rule, longint since, string param);
    int sp;
    longint limit;
    real need_ps;
    real gap_ps;
    if (!cmd_time.exists(since)) begin
      flag("model_history", $sformatf("%s: no time kept for cycle %0d", rule, since));
      return;
    end
    sp = int'(cmd_sp[since]);
    limit = param_value(cfg.timing[sp], param);
    need_ps = real'(limit) * cfg.period_ns[sp] * 1000.0;
    gap_ps = $realtime - cmd_time[since];
    n_time_checks++;
    if (gap_ps < need_ps - 1.0) begin
      flag(rule, $sformatf(
           "after %0.3f of %0.3f ns (%0d cycles of SP%0d)",
           gap_ps / 1000.0,
           need_ps / 1000.0,
           limit,
           sp
           ));
    end
  endfunction

  static function longint param_value(timing_t x, string param);
    longint v;
    case (param)
      "tRCD": v = longint'(x.t_rcd);
      "tRP": v = longint'(x.t_rp);
      "tRAS": v = longint'(x.t_ras);
      "tRTP": v = longint'(x.t_rtp);
      "tWR": v = longint'(x.t_wr);
      "tRRD": v = longint'(x.t_rrd);
      "tFAW": v = longint'(x.t_faw);
      "tCCD_S": v = longint'(x.t_ccd_s);
      "tCCD_L": v = longint'(x.t_ccd_l);
      "tWTR": v = longint'(x.t_wtr);
      "tRTW": v = longint'(x.t_rtw);
      "tRFCpb": v = longint'(x.t_rfcpb);
      "tRFCab": v = longint'(x.t_rfcab);
      "tpbR2pbR": v = longint'(x.t_pbr2pbr);
      "tMRW": v = longint'(x.t_mrw);
      "tMRD": v = longint'(x.t_mrd);
      "tXP": v = longint'(x.t_xp);
      "tCKE": v = longint'(x.t_cke);
      "tXSR": v = longint'(x.t_xsr);
      "tSR": v = longint'(x.t_sr);
      default: $fatal(1, "fy_device: no timing parameter %s", param);
    endcase
    return (v == 0) ? 1 : v;
  endfunction

  // History times are kept only for cycles a rule can still refer to.
  function void prune_history();
    longint oldest = cycle;
    longint key;
    int found;
    for (int b = 0; b < NUM_BANKS; b++) begin
      oldest = keep_from(oldest, act_at[b]);
      oldest = keep_from(oldest, pre_at[b]);
      oldest = keep_from(oldest, rd_at[b]);
      oldest = keep_from(oldest, wr_at[b]);
      oldest = keep_from(oldest, refpb_at[b]);
    end
    for (int g = 0; g < NumBg; g++) oldest = keep_from(oldest, col_at_bg[g]);
    foreach (faw_window[i]) oldest = keep_from(oldest, faw_window[i]);
    oldest = keep_from(oldest, last_act);
    oldest = keep_from(oldest, last_rd);
    oldest = keep_from(oldest, last_wr);
    oldest = keep_from(oldest, last_pre);
    oldest = keep_from(oldest, last_preab);
    oldest = keep_from(oldest, last_refpb);
    oldest = keep_from(oldest, last_refab);
    oldest = keep_from(oldest, last_mrw);
    oldest = keep_from(oldest, last_pde);
    oldest = keep_from(oldest, last_pdx);
    oldest = keep_from(oldest, last_sre);
    oldest = keep_from(oldest, last_srx);
    found  = cmd_time.first(key);
    while (found != 0 && key < oldest) begin
      cmd_time.delete(key);
      cmd_sp.delete(key);
      found = cmd_time.first(key);
    end
  endfunction

  static function longint keep_from(longint oldest, longint at);
    return (at != Never && at < oldest) ? at : oldest;
  endfunction

  // STORAGE
  static function logic [255:0] fill_pattern(dram_addr_t addr);
    logic [255:0] data;
    for (int w = 0; w < 8; w++) begin
      data[32*w+:32] = {3'(w), 3'b101, 26'(addr)};
    end
    return data;
  endfunction

  function logic [255:0] peek(dram_addr_t addr);
    return store.exists(addr) ? store[addr] : fill_pattern(addr);
  endfunction

  // BACKDOOR
  // Stored bytes of one burst location, and whether any WR has reached it
  // since the last INIT.
  function logic [255:0] backdoor_read(logic [BG_W-1:0] bg, logic [BA_W-1:0] bank,
                                       logic [ROW_W-1:0] row, logic [COL_W-1:0] col,
                                       output bit written);
    dram_addr_t addr;
    addr.bg   = bg;
    addr.bank = bank;
    addr.row  = row;
    addr.col  = col;
    written   = store.exists(addr);
    return peek(addr);
  endfunction

  // Every written location whose stored bytes equal data.
  function void backdoor_find(logic [255:0] data, output dram_addr_t found[$]);
    found.delete();
    foreach (store[addr]) if (store[addr] === data) found.push_back(addr);
  endfunction

  // UTILIZATION
  // Column commands per cycle over cycles from_cycle to to_cycle - 1.
  function real utilization(longint from_cycle, longint to_cycle);
    longint n = 0;
    if (to_cycle <= from_cycle) return 0.0;
    n = count_col_before(to_cycle) - count_col_before(from_cycle);
    return real'(n) / real'(to_cycle - from_cycle);
  endfunction

  function longint count_col_before(longint at_cycle);
    longint low = 0;
    longint high = longint'(col_cycles.size());
    while (low < high) begin
      longint mid = (low + high) / 2;
      if (col_cycles[mid] < at_cycle) low = mid + 1;
      else high = mid;
    end
    return low;
  endfunction

  // CLOCK GENERATOR EVENTS
  task watch_clock();
    forever begin
      @(posedge cvif.ack);
      cmd_text = "clock";
      if (cvif.stop === 1'b1) begin
        n_clock_stops++;
        if (initialized && !self_refresh) begin
          flag("clock_stop_outside_sr", "clock stop acknowledged");
        end
      end else begin
        n_rate_changes++;
        if (initialized && !(vif.req === 1'b1 && vif.ack === 1'b1)) begin
          flag("clock_change_early", "rate change without an acknowledged PHY request");
        end
        if (follow_clock) begin
          dev_sp = cvif.cur_sp;
          prepared_sp = cvif.cur_sp;
          follow_clock = 1'b0;
        end else begin
          dev_sp = prepared_sp;
        end
        wrong_sp_reported = 1'b0;
      end
    end
  endtask

  // ONE EDGE
  function void step();
    phy_cmd_t row_cmd;
    phy_cmd_t col_cmd;

    cycle++;
    cur_sp = (cvif.cur_sp > 2'd2) ? 2'd2 : cvif.cur_sp;
    tm = cfg.timing[cur_sp];
    cycles_at_sp[cur_sp]++;
    cmd_text = "-";

    // A gap of more than one and a half periods is a stopped or gated cclk.
    if (edge_seen && (cur_sp != last_edge_sp ||
        $realtime - last_edge_time > 1.5 * cfg.period_ns[last_edge_sp] * 1000.0)) begin
      segment_start = cycle;
    end
    if (cycle % 1024 == 0) prune_history();

    account_refresh();
    take_write_data();

    row_cmd = vif.cmd[0];
    col_cmd = vif.cmd[1];
    check_slots(row_cmd, col_cmd);

    // Timing is checked against earlier cycles only. Two commands of one cycle
    // are ordered by the slot rules, and the column slot is applied first.
    if (col_cmd.cmd != CMD_NOP) command(col_cmd, 1);
    if (row_cmd.cmd != CMD_NOP) command(row_cmd, 0);
    if (col_cmd.cmd != CMD_NOP) note(col_cmd);
    if (row_cmd.cmd != CMD_NOP) note(row_cmd);

    last_edge_sr = self_refresh;
  endfunction

  // REFRESH ACCOUNTING
  // The time since the previous edge counts at that edge's set point unless the
  // device was in self-refresh, and each bank's share of its limit adds up.
  function void account_refresh();
    realtime now = $realtime;
    if (refresh_armed && edge_seen && !last_edge_sr) begin
      real share = (now - last_edge_time) / cfg.refresh_limit_ps(int'(last_edge_sp));
      refresh_owed += share * cfg.refresh_limit_trefipb;
      if (refresh_owed > refresh_owed_max) refresh_owed_max = refresh_owed;
      if (refresh_owed > cfg.postpone_limit + cfg.postpone_slack + 1.0e-9 && !refresh_overdue) begin
        refresh_overdue = 1'b1;
        flag("refresh_postponed", $sformatf(
             "%0.2f refreshes owed, limit %0.0f postponed", refresh_owed, cfg.postpone_limit));
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        refresh_used[b] += share;
        if (refresh_used[b] > 1.0 + 1.0e-9 && !refresh_late[b]) begin
          refresh_late[b] = 1'b1;
          flag("refresh_deadline", $sformatf("bank %0d not refreshed in time", b));
        end
      end
    end
    edge_seen = 1'b1;
    last_edge_time = now;
    last_edge_sp = cur_sp;
  endfunction

  // WRITE DATA
  function void take_write_data();
    if (wr_due) begin
      if (vif.wr_valid !== 1'b1) begin
        if (!controller_in_reset) flag("wdata_missing", "no write data one cycle after WR");
      end else begin
        logic [255:0] data = peek(wr_addr);
        for (int k = 0; k < 32; k++) begin
          if (vif.wr_strb[k]) data[8*k+:8] = vif.wr_data[8*k+:8];
        end
        store[wr_addr] = data;
      end
    end else if (vif.wr_valid === 1'b1) begin
      flag("wdata_spurious", "write data without a WR in the previous cycle");
    end
    wr_due = 1'b0;
  endfunction

  // SLOT RULES
  static function bit is_column(phy_cmd_e c);
    return c == CMD_RD || c == CMD_WR;
  endfunction

  static function bit is_bank(phy_cmd_e c);
    return c == CMD_ACT || c == CMD_RD || c == CMD_WR || c == CMD_PRE || c == CMD_REFPB;
  endfunction

  static function bit is_all_bank(phy_cmd_e c);
    return c == CMD_PREAB || c == CMD_REFAB || c == CMD_MRW || c == CMD_PDE ||
        c == CMD_PDX || c == CMD_SRE || c == CMD_SRX;
  endfunction

  function void check_slots(phy_cmd_t row_cmd, phy_cmd_t col_cmd);
    cmd_text = describe(row_cmd, col_cmd);
    if (is_column(row_cmd.cmd)) begin
      flag("slot_row", "column command in the row slot");
    end
    if (col_cmd.cmd != CMD_NOP && !is_column(col_cmd.cmd)) begin
      flag("slot_column", "row command in the column slot");
    end
    if (is_bank(
            row_cmd.cmd
        ) && is_bank(
            col_cmd.cmd
        ) && row_cmd.bg == col_cmd.bg && row_cmd.bank == col_cmd.bank) begin
      flag("slot_same_bank", "both slots on one bank");
    end
    if ((is_all_bank(
            row_cmd.cmd
        ) || is_all_bank(
            col_cmd.cmd
        )) && (is_column(
            row_cmd.cmd
        ) || is_column(
            col_cmd.cmd
        ))) begin
      flag("slot_all_bank", "all-bank command with a column command");
    end
  endfunction

  static function string describe_one(phy_cmd_t c);
    case (c.cmd)
      CMD_ACT: return $sformatf("ACT bg%0d ba%0d row %0h", c.bg, c.bank, c.row);
      CMD_RD, CMD_WR, CMD_PRE, CMD_REFPB:
      return $sformatf("%s bg%0d ba%0d col %0d", c.cmd.name(), c.bg, c.bank, c.col);
      CMD_MRW: return $sformatf("MRW %0h=%0h", c.mr_addr, c.mr_data);
      default: return c.cmd.name() == "" ? $sformatf("cmd %0d", c.cmd) : c.cmd.name();
    endcase
  endfunction

  static function string describe(phy_cmd_t row_cmd, phy_cmd_t col_cmd);
    if (col_cmd.cmd == CMD_NOP) return describe_one(row_cmd);
    if (row_cmd.cmd == CMD_NOP) return describe_one(col_cmd);
    return {describe_one(row_cmd), " + ", describe_one(col_cmd)};
  endfunction

  // CHECK AND APPLY ONE COMMAND
  function void command(phy_cmd_t c, int slot);
    int b = int'(bank_index(c.bg, c.bank));
    dram_addr_t addr;

    if ($isunknown(c.cmd) || int'(c.cmd) > int'(CMD_SRX)) begin
      flag("bad_command", $sformatf("code %0d in slot %0d", c.cmd, slot));
      return;
    end

    // STATE AND HANDSHAKES
    if (!initialized) begin
      flag("not_initialized", "command before the first INIT");
    end
    if (vif.req === 1'b1 || vif.ack === 1'b1) begin
      flag("phy_handshake", "command during a PHY request");
    end
    if (initialized && dev_sp != cur_sp && !wrong_sp_reported) begin
      wrong_sp_reported = 1'b1;
      flag("wrong_sp", $sformatf("device at SP%0d, cclk at SP%0d", dev_sp, cur_sp));
    end
    if (power_down && c.cmd != CMD_PDX) begin
      flag("in_power_down", "only PDX is allowed in power-down");
    end
    if (self_refresh && c.cmd != CMD_SRX) begin
      flag("in_self_refresh", "only SRX is allowed in self-refresh");
    end

    // RULES AFTER ANY COMMAND
    need("tRFCab", last_refab, tm.t_rfcab);
    if (c.cmd == CMD_MRW) need("tMRW", last_mrw, tm.t_mrw);
    else need("tMRD", last_mrw, tm.t_mrd);
    need("tXP", last_pdx, tm.t_xp);
    need("tXSR", last_srx, tm.t_xsr);
    check_xsr_time();
    switch_window_step(c.cmd);

    case (c.cmd)
      CMD_ACT: begin
        need("tRP", pre_at[b], tm.t_rp);
        need("tRP", last_preab, tm.t_rp);
        need("tRFCpb", refpb_at[b], tm.t_rfcpb);
        need("tRRD", last_act, tm.t_rrd);
        if (faw_window.size() == 4) need("tFAW", faw_window[0], tm.t_faw);
        if (bank_open[b]) flag("bank_open", "ACT to an open bank");
        bank_open[b] = 1'b1;
        open_row[b]  = c.row;
        n_act++;
      end

      CMD_RD, CMD_WR: begin
        need("tRCD", act_at[b], tm.t_rcd);
        for (int g = 0; g < NumBg; g++) begin
          if (g == int'(c.bg)) need("tCCD_L", col_at_bg[g], tm.t_ccd_l);
          else need("tCCD_S", col_at_bg[g], tm.t_ccd_s);
        end
        if (!bank_open[b]) begin
          flag("bank_closed", $sformatf("%s to a closed bank", c.cmd.name()));
        end
        addr.row  = open_row[b];
        addr.bank = c.bank;
        addr.bg   = c.bg;
        addr.col  = c.col;
        if (c.cmd == CMD_RD) begin
          need("tWTR", last_wr, tm.t_wtr);
          push_read(addr);
          n_rd++;
        end else begin
          need("tRTW", last_rd, tm.t_rtw);
          wr_due  = 1'b1;
          wr_addr = addr;
          n_wr++;
        end
        n_col++;
        col_at_sp[cur_sp]++;
        if (col_cycles.size() == 0 || col_cycles[$] != cycle) col_cycles.push_back(cycle);
      end

      CMD_PRE: begin
        need("tRAS", act_at[b], tm.t_ras);
        need("tRTP", rd_at[b], tm.t_rtp);
        need("tWR", wr_at[b], tm.t_wr);
        if (!bank_open[b]) flag("bank_closed", "PRE to a closed bank");
        bank_open[b] = 1'b0;
        n_pre++;
      end

      CMD_PREAB: begin
        if (cfg.extra_rules) begin
          for (int i = 0; i < NUM_BANKS; i++) begin
            if (bank_open[i]) begin
              need("tRAS_preab", act_at[i], tm.t_ras, "tRAS");
              need("tRTP_preab", rd_at[i], tm.t_rtp, "tRTP");
              need("tWR_preab", wr_at[i], tm.t_wr, "tWR");
            end
          end
        end
        for (int i = 0; i < NUM_BANKS; i++) bank_open[i] = 1'b0;
        n_preab++;
      end

      CMD_REFPB: begin
        need("tRP", pre_at[b], tm.t_rp);
        need("tRP", last_preab, tm.t_rp);
        need("tRFCpb", refpb_at[b], tm.t_rfcpb);
        for (int i = 0; i < NUM_BANKS; i++) begin
          if (i != b) need("tpbR2pbR", refpb_at[i], tm.t_pbr2pbr);
        end
        if (bank_open[b]) flag("bank_open", "REFpb to an open bank");
        refresh_used[b] = 0.0;
        refresh_late[b] = 1'b0;
        refresh_owed -= 1.0;
        refresh_overdue = 1'b0;
        n_refpb++;
        n_ref++;
      end

      CMD_REFAB: begin
        need("tRP", last_preab, tm.t_rp);
        if (cfg.extra_rules) begin
          need("tRP_refab", last_pre, tm.t_rp, "tRP");
          need("tRFCpb_refab", last_refpb, tm.t_rfcpb, "tRFCpb");
        end
        for (int i = 0; i < NUM_BANKS; i++) begin
          if (bank_open[i]) begin
            flag("refab_open", $sformatf("REFab with bank %0d open", i));
            break;
          end
        end
        refresh_owed = refresh_armed ? refresh_owed - 16.0 : 0.0;
        if (refresh_owed < -cfg.postpone_limit) refresh_owed = -cfg.postpone_limit;
        refresh_overdue = 1'b0;
        refresh_armed = 1'b1;
        for (int i = 0; i < NUM_BANKS; i++) begin
          refresh_used[i] = 0.0;
          refresh_late[i] = 1'b0;
        end
        n_refab++;
        n_ref++;
      end

      CMD_MRW: begin
        if (c.mr_addr == MR_ADDR_W'(cfg.fsp_mr_addr)) begin
          if (c.mr_data <= 8'd2) prepared_sp = c.mr_data[SP_W-1:0];
          else flag("fsp_value", $sformatf("set point %0d", c.mr_data));
        end
        n_mrw++;
      end

      CMD_PDE: begin
        power_down = 1'b1;
        n_pde++;
      end

      CMD_PDX: begin
        need("tCKE", last_pde, tm.t_cke);
        if (!power_down) flag("pdx_without_pde", "PDX outside power-down");
        power_down = 1'b0;
        n_pdx++;
      end

      CMD_SRE: begin
        if (cfg.extra_rules) begin
          for (int i = 0; i < NUM_BANKS; i++) begin
            if (bank_open[i]) begin
              flag("sre_open", $sformatf("SRE with bank %0d open", i));
              break;
            end
          end
        end
        self_refresh = 1'b1;
        n_sre++;
      end

      CMD_SRX: begin
        need("tSR", last_sre, tm.t_sr);
        if (!self_refresh) flag("srx_without_sre", "SRX outside self-refresh");
        self_refresh = 1'b0;
        n_srx++;
      end

      default: ;
    endcase
  endfunction

  // Called before the command is applied, so refresh_owed is the count
  // the refresh found.
  function void switch_window_step(phy_cmd_e code);
    case (code)
      CMD_PREAB, CMD_SRX: begin
        switch_window = 1'b1;
        switch_mrw_seen = 1'b0;
        switch_refresh_at = Never;
      end
      CMD_ACT, CMD_RD, CMD_WR, CMD_PDE: begin
        switch_window = 1'b0;
        switch_refresh_at = Never;
      end
      CMD_REFPB, CMD_REFAB: begin
        if (switch_window && refresh_armed &&
            (switch_refresh_at == Never || refresh_owed < switch_refresh_owed)) begin
          switch_refresh_owed = refresh_owed;
          switch_refresh_at = cycle;
        end
      end
      CMD_MRW, CMD_SRE: begin
        if (switch_window && (code == CMD_MRW || switch_mrw_seen) && switch_refresh_at != Never &&
            switch_refresh_owed < cfg.postpone_limit - cfg.switch_refresh_slack - 1.0e-9) begin
          flag("refresh_in_switch", $sformatf(
               "refresh in cycle %0d with %0.2f owed, between the MRW entries of a switch",
               switch_refresh_at, switch_refresh_owed));
        end
        if (code == CMD_MRW) switch_mrw_seen = 1'b1;
        switch_refresh_at = Never;
      end
      default: ;
    endcase
  endfunction

  // tXSR again in absolute time, at the period of the device's own set point.
  function void check_xsr_time();
    real need_ps;
    real gap_ps;
    int unsigned t;
    if (last_srx == Never) return;
    t = (cfg.timing[dev_sp].t_xsr == 0) ? 1 : int'(cfg.timing[dev_sp].t_xsr);
    need_ps = real'(t) * cfg.period_ns[dev_sp] * 1000.0;
    gap_ps = $realtime - srx_time;
    if (gap_ps < need_ps - 1.0) begin
      flag("tXSR_ns", $sformatf("after %0.3f of %0.3f ns", gap_ps / 1000.0, need_ps / 1000.0));
    end
  endfunction

  // History is written after both slots so that the commands of one cycle do
  // not time against each other.
  function void note(phy_cmd_t c);
    int b = int'(bank_index(c.bg, c.bank));
    cmd_time[cycle] = $realtime;
    cmd_sp[cycle]   = cur_sp;
    case (c.cmd)
      CMD_ACT: begin
        act_at[b] = cycle;
        last_act  = cycle;
        faw_window.push_back(cycle);
        if (faw_window.size() > 4) void'(faw_window.pop_front());
      end
      CMD_RD: begin
        rd_at[b] = cycle;
        last_rd = cycle;
        col_at_bg[c.bg] = cycle;
      end
      CMD_WR: begin
        wr_at[b] = cycle;
        last_wr = cycle;
        col_at_bg[c.bg] = cycle;
      end
      CMD_PRE: begin
        pre_at[b] = cycle;
        last_pre  = cycle;
      end
      CMD_PREAB: last_preab = cycle;
      CMD_REFPB: begin
        refpb_at[b] = cycle;
        last_refpb  = cycle;
      end
      CMD_REFAB: last_refab = cycle;
      CMD_MRW:   last_mrw = cycle;
      CMD_PDE:   last_pde = cycle;
      CMD_PDX:   last_pdx = cycle;
      CMD_SRE:   last_sre = cycle;
      CMD_SRX: begin
        last_srx = cycle;
        srx_time = $realtime;
      end
      default:   ;
    endcase
  endfunction

  // Bank the fixed refresh order visits next: the one after the last REFpb.
  function int next_refresh_bank();
    int last;
    last = -1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (refpb_at[b] != Never && (last < 0 || refpb_at[b] > refpb_at[last])) last = b;
    end
    return (last + 1) % NUM_BANKS;
  endfunction

  // READ RETURN
  function void push_read(dram_addr_t addr);
    read_burst_t burst;
    longint latency = (cfg.rd_latency < 1) ? 1 : longint'(cfg.rd_latency);
    burst.due  = cycle + latency;
    burst.addr = addr;
    burst.data = peek(addr);
    if (rd_pipe.size() != 0 && rd_pipe[$].due >= burst.due) burst.due = rd_pipe[$].due + 1;
    rd_pipe.push_back(burst);
  endfunction

  // REPORT
  function void report();
    string text = "";
    foreach (rule_count[rule]) text = {text, $sformatf(" %s=%0d", rule, rule_count[rule])};
    $display("%s: %0d cycles, %0d violations%s", name, cycle, violations, text);
    $display("%s: ACT %0d RD %0d WR %0d PRE %0d PREAB %0d REFpb %0d REFab %0d MRW %0d", name,
             n_act, n_rd, n_wr, n_pre, n_preab, n_refpb, n_refab, n_mrw);
    $display("%s: PDE %0d PDX %0d SRE %0d SRX %0d INIT %0d rate changes %0d clock stops %0d", name,
             n_pde, n_pdx, n_sre, n_srx, n_init, n_rate_changes, n_clock_stops);
    $display("%s: %0d rules checked in absolute time across a set-point change or clock stop",
             name, n_time_checks);
    $display("%s: most refreshes owed %0.2f (limit %0.0f postponed)", name, refresh_owed_max,
             cfg.postpone_limit);
    for (int sp = 0; sp < NUM_SP; sp++) begin
      if (cycles_at_sp[sp] != 0) begin
        $display("%s: SP%0d %0d cycles, %0d column commands, utilization %0.3f", name, sp,
                 cycles_at_sp[sp], col_at_sp[sp], real'(col_at_sp[sp]) / real'(cycles_at_sp[sp]));
      end
    end
  endfunction

endclass
