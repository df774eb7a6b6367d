class fy_dev_unit_driver;

  typedef struct {
    longint cycle;
    string  rule;
  } expect_t;

  typedef struct {
    longint       cycle;  // cycle rd_valid is expected
    longint       seq;
    logic [255:0] data;
  } read_expect_t;

  localparam longint Never = -(longint'(1) <<< 40);

  string name;
  virtual fy_phy_if vif;
  virtual fy_clk_if cvif;
  fy_dev_cfg cfg;
  fy_device dev;
  fy_phy_model phy;
  bit has_clkgen;

  // DRIVEN STATE
  longint last_cycle = 0;  // cycle of the last call
  bit wdata_next = 1'b0;
  bit auto_wdata = 1'b1;
  logic [255:0] wdata_q;
  logic [31:0] wstrb_q;

  // EXPECTED RESULTS
  expect_t expected[$];
  int log_mark = 0;
  logic [255:0] model[dram_addr_t];
  logic [ROW_W-1:0] row_of[NUM_BANKS];
  bit open_of[NUM_BANKS];
  read_expect_t rd_expect[$];
  longint rd_seq = 0;
  longint err_seq[$];
  bit random_errors = 1'b0;
  int unsigned read_mismatches = 0;
  int unsigned reads_checked = 0;
  int unsigned errors_seen = 0;

  // COMMAND HISTORY FOR EARLIEST ISSUE
  longint act_at[NUM_BANKS];
  longint pre_at[NUM_BANKS];
  longint rd_at[NUM_BANKS];
  longint wr_at[NUM_BANKS];
  longint refpb_at[NUM_BANKS];
  longint col_bg_at[4];
  longint acts[$];
  longint h_rd, h_wr, h_pre, h_preab, h_refpb, h_refab, h_mrw, h_pde, h_pdx, h_sre, h_srx;

  function new(string name, virtual fy_phy_if vif, virtual fy_clk_if cvif, fy_dev_cfg cfg,
               fy_device dev, fy_phy_model phy, bit has_clkgen);
    this.name = name;
    this.vif = vif;
    this.cvif = cvif;
    this.cfg = cfg;
    this.dev = dev;
    this.phy = phy;
    this.has_clkgen = has_clkgen;
    forget();
  endfunction

  function void forget();
    model.delete();
    acts.delete();
    for (int b = 0; b < NUM_BANKS; b++) begin
      open_of[b] = 1'b0;
      row_of[b] = '0;
      act_at[b] = Never;
      pre_at[b] = Never;
      rd_at[b] = Never;
      wr_at[b] = Never;
      refpb_at[b] = Never;
    end
    for (int g = 0; g < 4; g++) col_bg_at[g] = Never;
    h_rd = Never;
    h_wr = Never;
    h_pre = Never;
    h_preab = Never;
    h_refpb = Never;
    h_refab = Never;
    h_mrw = Never;
    h_pde = Never;
    h_pdx = Never;
    h_sre = Never;
    h_srx = Never;
  endfunction

  // COMMAND WORDS
  static function phy_cmd_t mk(phy_cmd_e code, int bank = 0, int row = 0, int col = 0,
                               int mr_addr = 0, int mr_data = 0);
    phy_cmd_t c;
    c = '0;
    c.cmd = code;
    c.bg = BG_W'(bank >> BA_W);
    c.bank = BA_W'(bank);
    c.row = ROW_W'(row);
    c.col = COL_W'(col);
    c.mr_addr = MR_ADDR_W'(mr_addr);
    c.mr_data = MR_DATA_W'(mr_data);
    return c;
  endfunction

  function dram_addr_t addr_of(int bank, int col);
    dram_addr_t a;
    a.row  = row_of[bank];
    a.bg   = BG_W'(bank >> BA_W);
    a.bank = BA_W'(bank);
    a.col  = COL_W'(col);
    return a;
  endfunction

  function logic [255:0] model_peek(dram_addr_t a);
    return model.exists(a) ? model[a] : fy_device::fill_pattern(a);
  endfunction

  // ONE CYCLE
  task cyc(phy_cmd_t row_cmd = '0, phy_cmd_t col_cmd = '0);
    @(dev.edge_done);
    last_cycle = dev.cycle + 1;
    vif.cmd <= {col_cmd, row_cmd};

    if (wdata_next) begin
      vif.wr_valid <= 1'b1;
      vif.wr_data  <= wdata_q;
      vif.wr_strb  <= wstrb_q;
    end else begin
      vif.wr_valid <= 1'b0;
    end
    wdata_next = 1'b0;

    apply(col_cmd);
    apply(row_cmd);
  endtask

  task nop(longint n = 1);
    for (longint i = 0; i < n; i++) cyc();
  endtask

  // The next command comes n cycles after the last one.
  task gap(longint n);
    for (longint i = 1; i < n; i++) cyc();
  endtask

  // Bookkeeping of what the device must do with a command.
  function void apply(phy_cmd_t c);
    int b = int'(bank_index(c.bg, c.bank));
    dram_addr_t a;
    read_expect_t r;
    case (c.cmd)
      CMD_ACT: begin
        open_of[b] = 1'b1;
        row_of[b]  = c.row;
        act_at[b]  = last_cycle;
        acts.push_back(last_cycle);
        if (acts.size() > 4) void'(acts.pop_front());
      end
      CMD_RD: begin
        a = addr_of(b, int'(c.col));
        rd_seq++;
        r.cycle = last_cycle + longint'(cfg.rd_latency);
        r.seq   = rd_seq;
        r.data  = model_peek(a);
        rd_expect.push_back(r);
        rd_at[b] = last_cycle;
        h_rd = last_cycle;
        col_bg_at[c.bg] = last_cycle;
      end
      CMD_WR: begin
        logic [255:0] merged;
        a = addr_of(b, int'(c.col));
        for (int w = 0; w < 8; w++) wdata_q[32*w+:32] = $urandom;
        wstrb_q = $urandom;
        merged  = model_peek(a);
        for (int k = 0; k < 32; k++) if (wstrb_q[k]) merged[8*k+:8] = wdata_q[8*k+:8];
        if (auto_wdata) begin
          model[a]   = merged;
          wdata_next = 1'b1;
        end
        wr_at[b] = last_cycle;
        h_wr = last_cycle;
        col_bg_at[c.bg] = last_cycle;
      end
      CMD_PRE: begin
        open_of[b] = 1'b0;
        pre_at[b] = last_cycle;
        h_pre = last_cycle;
      end
      CMD_PREAB: begin
        for (int i = 0; i < NUM_BANKS; i++) open_of[i] = 1'b0;
        h_preab = last_cycle;
      end
      CMD_REFPB: begin
        refpb_at[b] = last_cycle;
        h_refpb = last_cycle;
      end
      CMD_REFAB: h_refab = last_cycle;
      CMD_MRW:   h_mrw = last_cycle;
      CMD_PDE:   h_pde = last_cycle;
      CMD_PDX:   h_pdx = last_cycle;
      CMD_SRE:   h_sre = last_cycle;
      CMD_SRX:   h_srx = last_cycle;
      default:   ;
    endcase
  endfunction

  // SINGLE COMMANDS
  task act(int bank, int row = 1);
    cyc(mk(CMD_ACT, bank, row));
  endtask
  task rd(int bank, int col = 0);
    cyc('0, mk(CMD_RD, bank, 0, col));
  endtask
  task wr(int bank, int col = 0);
    cyc('0, mk(CMD_WR, bank, 0, col));
  endtask
  task pre(int bank);
    cyc(mk(CMD_PRE, bank));
  endtask
  task preab();
    cyc(mk(CMD_PREAB));
  endtask
  task refpb(int bank);
    cyc(mk(CMD_REFPB, bank));
  endtask
  task refab();
    cyc(mk(CMD_REFAB));
  endtask
  task mrw(int mr_addr, int mr_data);
    cyc(mk(CMD_MRW, 0, 0, 0, mr_addr, mr_data));
  endtask
  task one(phy_cmd_e code);
    cyc(mk(code));
  endtask

  // EXPECTED VIOLATIONS
  function void expect_here(string rule);
    expect_t e;
    e.cycle = last_cycle;
    e.rule  = rule;
    expected.push_back(e);
  endfunction

  function void expect_at(longint cycle, string rule);
    expect_t e;
    e.cycle = cycle;
    e.rule  = rule;
    expected.push_back(e);
  endfunction

  function void mark();
    expected.delete();
    log_mark = dev.log.size();
  endfunction

  // Every expected violation must be logged in its cycle, and nothing else.
  function bit compare(output string text);
    bit used[$];
    bit ok = 1'b1;
    text = "";
    foreach (expected[i]) used.push_back(1'b0);
    for (int i = log_mark; i < dev.log.size(); i++) begin
      bit found = 1'b0;
      foreach (expected[j]) begin
        if (!used[j] && expected[j].rule == dev.log[i].rule && expected[j].cycle == dev.log[i].cycle)
        begin
          used[j] = 1'b1;
          found   = 1'b1;
          break;
        end
      end
      if (!found) begin
        ok   = 1'b0;
        text = {text, $sformatf(" unexpected %s@%0d", dev.log[i].rule, dev.log[i].cycle)};
      end
    end
    foreach (expected[j]) begin
      if (!used[j]) begin
        ok   = 1'b0;
        text = {text, $sformatf(" missing %s@%0d", expected[j].rule, expected[j].cycle)};
      end
    end
    return ok;
  endfunction

  // READ RETURN MONITOR
  // Sampled after the device has taken the edge and before the PHY model's new
  // values land, so rd_valid belongs to the cycle the device just checked.
  task monitor();
    forever begin
      @(dev.edge_done);
      if (vif.rd_valid === 1'b1) check_return();
    end
  endtask

  function void check_return();
    read_expect_t r;
    bit err_expected = 1'b0;
    if (rd_expect.size() == 0) begin
      read_mismatches++;
      $display("%s: cycle %0d unexpected read burst", name, dev.cycle);
      return;
    end
    r = rd_expect.pop_front();
    reads_checked++;
    foreach (err_seq[i]) begin
      if (err_seq[i] == r.seq) begin
        err_expected = 1'b1;
        err_seq.delete(i);
        break;
      end
    end
    if (vif.rd_err === 1'b1) errors_seen++;
    if (r.cycle != dev.cycle) begin
      read_mismatches++;
      $display("%s: read %0d in cycle %0d, expected %0d", name, r.seq, dev.cycle, r.cycle);
    end
    if (vif.rd_err !== err_expected && !(random_errors && vif.rd_err === 1'b1)) begin
      read_mismatches++;
      $display("%s: read %0d rd_err %0b, expected %0b", name, r.seq, vif.rd_err, err_expected);
    end
    if (vif.rd_data !== (vif.rd_err === 1'b1 ? ~r.data : r.data)) begin
      read_mismatches++;
      $display("%s: read %0d data mismatch", name, r.seq);
    end
  endfunction

  // Marks the nth read return from now as one that must carry rd_err.
  task inject(int nth);
    phy.inject_error(nth);
    err_seq.push_back(rd_seq - longint'(rd_expect.size()) + longint'(nth));
  endtask

  // HANDSHAKES
  longint clk_ack_cycle;  // cycle the device was in when clk_ack rose
  longint req_rise_cycle;  // first cycle with the PHY request high
  longint req_fall_cycle;  // first cycle with it low again

  task wait_phy_ack(logic level);
    while (vif.ack !== level) cyc();
  endtask

  task wait_clk_ack();
    while (cvif.ack !== 1'b1) cyc();
    clk_ack_cycle = dev.cycle - 1;
  endtask

  task clock_change(int sp);
    cyc();
    cvif.sp   <= 2'(sp);
    cvif.stop <= 1'b0;
    cvif.req  <= 1'b1;
    wait_clk_ack();
    cyc();
    cvif.req <= 1'b0;
    while (cvif.ack !== 1'b0) cyc();
  endtask

  // Stop the clock and raise wake wake_ns after it has stopped.
  task clock_stop(int wake_ns);
    cyc();
    cvif.sp   <= cvif.cur_sp;
    cvif.stop <= 1'b1;
    cvif.req  <= 1'b1;
    wait (cvif.ack === 1'b1);
    clk_ack_cycle = dev.cycle;
    wait (cvif.running === 1'b0);
    // verilator lint_off ZERODLY
    #(real'(wake_ns) * 1ns);
    // verilator lint_on ZERODLY
    cvif.wake = 1'b1;
    wait (cvif.running === 1'b1);
    cyc();
    cvif.req <= 1'b0;
    while (cvif.ack !== 1'b0) cyc();
    cvif.wake <= 1'b0;
    cvif.stop <= 1'b0;
  endtask

  // A PHY request with the rate change inside it, to clock_sp when given.
  task phy_request(phy_req_e kind, int sp, int clock_sp = -1);
    cyc();
    vif.req_type <= kind;
    vif.req_sp <= 2'(sp);
    vif.req <= 1'b1;
    req_rise_cycle = last_cycle;
    wait_phy_ack(1'b1);
    if (has_clkgen) clock_change(clock_sp < 0 ? sp : clock_sp);
    cyc();
    vif.req <= 1'b0;
    req_fall_cycle = last_cycle;
    wait_phy_ack(1'b0);
  endtask

  // INIT at a set point, its FSP MRW and the REFab.
  task init(int sp);
    rd_expect.delete();
    phy_request(PHY_REQ_INIT, sp);
    forget();
    nop(1);
    mrw(cfg.fsp_mr_addr, sp);
    gap(t(sp, "tMRD"));
    refab();
    gap(t(sp, "tRFCab"));
  endtask

  // A switch: PREAB, FSP MRW, SRE, PHY FREQ request with the rate change, SRX
  // and then xsr_cycles, by default tXSR of the target. The FSP MRW names
  // fsp_sp, by default the target, and is left out for -1.
  task switch_to(int sp, longint xsr_cycles = -1, int fsp_sp = -2);
    asap(mk(CMD_PREAB));
    if (fsp_sp == -2) fsp_sp = sp;
    if (fsp_sp >= 0) asap(mk(CMD_MRW, 0, 0, 0, cfg.fsp_mr_addr, fsp_sp));
    asap(mk(CMD_SRE));
    phy_request(PHY_REQ_FREQ, sp);
    asap(mk(CMD_SRX));
    gap(xsr_cycles < 0 ? t(sp, "tXSR") : xsr_cycles);
  endtask

  // TIMING VALUES
  function longint t(int sp, string p);
    timing_t x = cfg.timing[sp];
    longint  v;
    case (p)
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
      "tREFIpb": v = longint'(x.t_refipb);
      default: $fatal(1, "unknown parameter %s", p);
    endcase
    return (v == 0) ? 1 : v;
  endfunction

  // EARLIEST LEGAL ISSUE
  // The test's own reading of the timing rules, used for the legal streams.
  function longint earliest(phy_cmd_t c);
    int sp = int'(cvif.cur_sp);
    int b = int'(bank_index(c.bg, c.bank));
    longint e = last_cycle + 1;
    e = max(e, h_refab + t(sp, "tRFCab"));
    e = max(e, h_mrw + t(sp, c.cmd == CMD_MRW ? "tMRW" : "tMRD"));
    e = max(e, h_pdx + t(sp, "tXP"));
    e = max(e, h_srx + t(sp, "tXSR"));
    case (c.cmd)
      CMD_ACT: begin
        e = max(e, pre_at[b] + t(sp, "tRP"));
        e = max(e, h_preab + t(sp, "tRP"));
        e = max(e, refpb_at[b] + t(sp, "tRFCpb"));
        if (acts.size() != 0) e = max(e, acts[$] + t(sp, "tRRD"));
        if (acts.size() == 4) e = max(e, acts[0] + t(sp, "tFAW"));
      end
      CMD_RD, CMD_WR: begin
        e = max(e, act_at[b] + t(sp, "tRCD"));
        for (int g = 0; g < 4; g++) begin
          e = max(e, col_bg_at[g] + t(sp, g == int'(c.bg) ? "tCCD_L" : "tCCD_S"));
        end
        if (c.cmd == CMD_RD) e = max(e, h_wr + t(sp, "tWTR"));
        else e = max(e, h_rd + t(sp, "tRTW"));
      end
      CMD_PRE: e = max(e, close_time(b, sp));
      CMD_PREAB: begin
        for (int i = 0; i < NUM_BANKS; i++) if (open_of[i]) e = max(e, close_time(i, sp));
      end
      CMD_REFPB: begin
        e = max(e, pre_at[b] + t(sp, "tRP"));
        e = max(e, h_preab + t(sp, "tRP"));
        for (int i = 0; i < NUM_BANKS; i++) begin
          e = max(e, refpb_at[i] + t(sp, i == b ? "tRFCpb" : "tpbR2pbR"));
        end
      end
      CMD_REFAB: begin
        e = max(e, h_preab + t(sp, "tRP"));
        e = max(e, h_pre + t(sp, "tRP"));
        e = max(e, h_refpb + t(sp, "tRFCpb"));
      end
      CMD_PDX: e = max(e, h_pde + t(sp, "tCKE"));
      CMD_SRX: e = max(e, h_sre + t(sp, "tSR"));
      default: ;
    endcase
    return e;
  endfunction

  function longint close_time(int b, int sp);
    longint e = act_at[b] + t(sp, "tRAS");
    e = max(e, rd_at[b] + t(sp, "tRTP"));
    e = max(e, wr_at[b] + t(sp, "tWR"));
    return e;
  endfunction

  static function longint max(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  task asap(phy_cmd_t c);
    longint e = earliest(c);
    while (last_cycle + 1 < e) cyc();
    if (c.cmd == CMD_RD || c.cmd == CMD_WR) cyc('0, c);
    else cyc(c);
  endtask

endclass
