class fy_dev_unit_test;

  localparam int A = 0;  // bg0 ba0
  localparam int B = 4;  // bg1 ba0
  localparam int C = 1;  // bg0 ba1, same bank group as A
  localparam int D = 8;  // bg2 ba0
  localparam int E = 12;  // bg3 ba0
  localparam int Sp = 1;  // set point of the checking table

  fy_dev_unit_driver d;  // channel on the clock generator
  fy_dev_unit_driver fast;  // channel on a clock faster than its set point
  fy_dev_cfg cfg;

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned expected_total[fy_dev_unit_driver];  // violations the cases asked for
  string case_name;
  int unsigned mismatch_mark;

  // refresh schedule of the legal streams
  longint next_refresh;
  int refresh_bank;

  function new(fy_dev_unit_driver d, fy_dev_unit_driver fast);
    this.d = d;
    this.fast = fast;
    this.cfg = d.cfg;
  endfunction

  // RESULTS
  function void result(string name, bit ok, string text = "");
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s:%s", name, text);
    end
  endfunction

  task begin_case(string name, fy_dev_unit_driver x = null);
    if (x == null) x = d;
    case_name = name;
    x.mark();
    mismatch_mark = x.read_mismatches;
  endtask

  task end_case(fy_dev_unit_driver x = null);
    string text;
    bit ok;
    if (x == null) x = d;
    x.nop(3);
    ok = x.compare(text);
    if (!expected_total.exists(x)) expected_total[x] = 0;
    expected_total[x] += x.expected.size();
    if (x.read_mismatches != mismatch_mark) begin
      ok   = 1'b0;
      text = {text, $sformatf(" %0d read mismatches", x.read_mismatches - mismatch_mark)};
    end
    result(case_name, ok, text);
  endtask

  // Checking table with distinct values above one, so that one cycle early is
  // never the same cycle.
  static function timing_t checking_table();
    timing_t t;
    t.t_rcd = 4;
    t.t_rp = 5;
    t.t_ras = 9;
    t.t_rtp = 3;
    t.t_wr = 7;
    t.t_rrd = 3;
    t.t_faw = 14;
    t.t_ccd_s = 2;
    t.t_ccd_l = 4;
    t.t_wtr = 6;
    t.t_rtw = 5;
    t.t_rfcpb = 12;
    t.t_rfcab = 20;
    t.t_pbr2pbr = 7;
    t.t_mrw = 3;
    t.t_mrd = 4;
    t.t_xp = 3;
    t.t_cke = 4;
    t.t_xsr = 25;
    t.t_sr = 4;
    t.t_refipb = 39;
    return t;
  endfunction

  function longint t(string p);
    return d.t(Sp, p);
  endfunction

  // TIMING RULES
  // With early set, the last command comes one cycle before its limit.
  task timing_case(string name, string rule, bit early);
    longint e = early ? 1 : 0;
    d.init(Sp);
    begin_case($sformatf("%s %s", name, early ? "early" : "at limit"));
    case (name)
      "tRCD RD": begin
        d.act(A);
        d.gap(t("tRCD") - e);
        d.rd(A);
      end
      "tRCD WR": begin
        d.act(A);
        d.gap(t("tRCD") - e);
        d.wr(A);
      end
      "tRP PRE-ACT": begin
        d.act(A);
        d.gap(t("tRAS"));
        d.pre(A);
        d.gap(t("tRP") - e);
        d.act(A);
      end
      "tRP PRE-REFpb": begin
        d.act(A);
        d.gap(t("tRAS"));
        d.pre(A);
        d.gap(t("tRP") - e);
        d.refpb(A);
      end
      "tRP PREAB-ACT": begin
        d.act(A);
        d.gap(t("tRAS"));
        d.preab();
        d.gap(t("tRP") - e);
        d.act(B);
      end
      "tRP PREAB-REFpb": begin
        d.act(A);
        d.gap(t("tRAS"));
        d.preab();
        d.gap(t("tRP") - e);
        d.refpb(B);
      end
      "tRP PREAB-REFab": begin
        d.act(A);
        d.gap(t("tRAS"));
        d.preab();
        d.gap(t("tRP") - e);
        d.refab();
      end
      "tRAS": begin
        d.act(A);
        d.gap(t("tRAS") - e);
        d.pre(A);
      end
      "tRTP": begin
        d.act(A);
        d.gap(t("tRAS") - t("tRTP") + 1);
        d.rd(A);
        d.gap(t("tRTP") - e);
        d.pre(A);
      end
      "tWR": begin
        d.act(A);
        d.gap(t("tRCD"));
        d.wr(A);
        d.gap(t("tWR") - e);
        d.pre(A);
      end
      "tRRD": begin
        d.act(A);
        d.gap(t("tRRD") - e);
        d.act(B);
      end
      "tFAW": begin
        d.act(A);
        d.gap(t("tRRD"));
        d.act(B);
        d.gap(t("tRRD"));
        d.act(C);
        d.gap(t("tRRD"));
        d.act(D);
        d.gap(t("tFAW") - 3 * t("tRRD") - e);
        d.act(E);
      end
      "tCCD_S": begin
        d.act(A);
        d.gap(t("tRRD"));
        d.act(B);
        d.gap(t("tRCD"));
        d.rd(A);
        d.gap(t("tCCD_S") - e);
        d.rd(B);
      end
      "tCCD_L": begin
        d.act(A);
        d.gap(t("tRRD"));
        d.act(C);
        d.gap(t("tRCD"));
        d.rd(A);
        d.gap(t("tCCD_L") - e);
        d.rd(C);
      end
      "tWTR": begin
        d.act(A);
        d.gap(t("tRRD"));
        d.act(B);
        d.gap(t("tRCD"));
        d.wr(A);
        d.gap(t("tWTR") - e);
        d.rd(B);
      end
      "tRTW": begin
        d.act(A);
        d.gap(t("tRRD"));
        d.act(B);
        d.gap(t("tRCD"));
        d.rd(A);
        d.gap(t("tRTW") - e);
        d.wr(B);
      end
      "tRFCpb REFpb-ACT": begin
        d.refpb(A);
        d.gap(t("tRFCpb") - e);
        d.act(A);
      end
      "tRFCpb REFpb-REFpb": begin
        d.refpb(A);
        d.gap(t("tRFCpb") - e);
        d.refpb(A);
      end
      "tpbR2pbR": begin
        d.refpb(A);
        d.gap(t("tpbR2pbR") - e);
        d.refpb(B);
      end
      "tRFCab": begin
        d.refab();
        d.gap(t("tRFCab") - e);
        d.act(A);
      end
      "tMRW": begin
        d.mrw('h20, 1);
        d.gap(t("tMRW") - e);
        d.mrw('h21, 1);
      end
      "tMRD": begin
        d.mrw('h20, 1);
        d.gap(t("tMRD") - e);
        d.act(A);
      end
      "tCKE": begin
        d.one(CMD_PDE);
        d.gap(t("tCKE") - e);
        d.one(CMD_PDX);
      end
      "tXP": begin
        d.one(CMD_PDE);
        d.gap(t("tCKE"));
        d.one(CMD_PDX);
        d.gap(t("tXP") - e);
        d.act(A);
      end
      "tSR": begin
        d.one(CMD_SRE);
        d.gap(t("tSR") - e);
        d.one(CMD_SRX);
      end
      "tXSR": begin
        d.one(CMD_SRE);
        d.gap(t("tSR"));
        d.one(CMD_SRX);
        d.gap(t("tXSR") - e);
        d.act(A);
        if (early) d.expect_here("tXSR_ns");
      end
      "tRAS PREAB": begin
        d.act(A);
        d.gap(t("tRAS") - e);
        d.preab();
      end
      "tRTP PREAB": begin
        d.act(A);
        d.gap(t("tRAS") - t("tRTP") + 1);
        d.rd(A);
        d.gap(t("tRTP") - e);
        d.preab();
      end
      "tWR PREAB": begin
        d.act(A);
        d.gap(t("tRCD"));
        d.wr(A);
        d.gap(t("tWR") - e);
        d.preab();
      end
      "tRP PRE-REFab": begin
        d.act(A);
        d.gap(t("tRAS"));
        d.pre(A);
        d.gap(t("tRP") - e);
        d.refab();
      end
      "tRFCpb REFpb-REFab": begin
        d.refpb(A);
        d.gap(t("tRFCpb") - e);
        d.refab();
      end
      default: $fatal(1, "no stream for %s", name);
    endcase
    if (early) d.expect_here(rule);
    end_case();
  endtask

  task timing_cases();
    string names[$] = '{
        "tRCD RD",
        "tRCD WR",
        "tRP PRE-ACT",
        "tRP PRE-REFpb",
        "tRP PREAB-ACT",
        "tRP PREAB-REFpb",
        "tRP PREAB-REFab",
        "tRAS",
        "tRTP",
        "tWR",
        "tRRD",
        "tFAW",
        "tCCD_S",
        "tCCD_L",
        "tWTR",
        "tRTW",
        "tRFCpb REFpb-ACT",
        "tRFCpb REFpb-REFpb",
        "tpbR2pbR",
        "tRFCab",
        "tMRW",
        "tMRD",
        "tCKE",
        "tXP",
        "tSR",
        "tXSR",
        "tRAS PREAB",
        "tRTP PREAB",
        "tWR PREAB",
        "tRP PRE-REFab",
        "tRFCpb REFpb-REFab"
    };
    string rules[$] = '{
        "tRCD",
        "tRCD",
        "tRP",
        "tRP",
        "tRP",
        "tRP",
        "tRP",
        "tRAS",
        "tRTP",
        "tWR",
        "tRRD",
        "tFAW",
        "tCCD_S",
        "tCCD_L",
        "tWTR",
        "tRTW",
        "tRFCpb",
        "tRFCpb",
        "tpbR2pbR",
        "tRFCab",
        "tMRW",
        "tMRD",
        "tCKE",
        "tXP",
        "tSR",
        "tXSR",
        "tRAS_preab",
        "tRTP_preab",
        "tWR_preab",
        "tRP_refab",
        "tRFCpb_refab"
    };
    foreach (names[i]) begin
      timing_case(names[i], rules[i], 1'b0);
      timing_case(names[i], rules[i], 1'b1);
    end
  endtask

  // BANK, POWER AND SLOT RULES
  task state_case(string name);
    d.init(Sp);
    begin_case(name);
    case (name)
      "bank_open ACT": begin
        d.act(A);
        d.gap(t("tRAS"));
        d.act(A);
        d.expect_here("bank_open");
      end
      "bank_open REFpb": begin
        d.act(A);
        d.gap(t("tRAS"));
        d.refpb(A);
        d.expect_here("bank_open");
      end
      "bank_closed RD": begin
        d.rd(A);
        d.expect_here("bank_closed");
      end
      "bank_closed WR": begin
        d.wr(A);
        d.expect_here("bank_closed");
      end
      "bank_closed PRE": begin
        d.pre(A);
        d.expect_here("bank_closed");
      end
      "refab_open": begin
        d.act(A);
        d.gap(t("tRAS"));
        d.refab();
        d.expect_here("refab_open");
      end
      "sre_open": begin
        d.act(A);
        d.gap(t("tRAS"));
        d.one(CMD_SRE);
        d.expect_here("sre_open");
      end
      "in_power_down": begin
        d.one(CMD_PDE);
        d.gap(t("tCKE") + 4);
        d.act(A);
        d.expect_here("in_power_down");
      end
      "in_self_refresh": begin
        d.one(CMD_SRE);
        d.gap(t("tSR") + 4);
        d.act(A);
        d.expect_here("in_self_refresh");
      end
      "pdx_without_pde": begin
        d.one(CMD_PDX);
        d.expect_here("pdx_without_pde");
      end
      "srx_without_sre": begin
        d.one(CMD_SRX);
        d.expect_here("srx_without_sre");
      end
      "bad_command": begin
        d.cyc(fy_dev_unit_driver::mk(phy_cmd_e'(4'd13)));
        d.expect_here("bad_command");
      end
      "slot_row": begin
        d.act(A);
        d.gap(t("tRCD"));
        d.cyc(fy_dev_unit_driver::mk(CMD_RD, A));
        d.expect_here("slot_row");
      end
      "slot_column": begin
        d.cyc('0, fy_dev_unit_driver::mk(CMD_ACT, A, 1));
        d.expect_here("slot_column");
      end
      "both slots on two banks": begin
        d.act(A);
        d.gap(t("tRRD"));
        d.act(C);
        d.gap(t("tRAS"));
        d.cyc(fy_dev_unit_driver::mk(CMD_ACT, B, 2), fy_dev_unit_driver::mk(CMD_RD, A, 0, 1));
        d.gap(t("tRTW"));
        d.cyc(fy_dev_unit_driver::mk(CMD_PRE, A), fy_dev_unit_driver::mk(CMD_WR, C, 0, 2));
        d.gap(t("tWTR"));
        d.cyc(fy_dev_unit_driver::mk(CMD_REFPB, E), fy_dev_unit_driver::mk(CMD_RD, B, 0, 3));
        d.nop(longint'(cfg.rd_latency) + 2);
      end
      "slot_same_bank PRE+RD": begin
        d.act(A);
        d.gap(t("tRAS"));
        d.cyc(fy_dev_unit_driver::mk(CMD_PRE, A), fy_dev_unit_driver::mk(CMD_RD, A));
        d.expect_here("slot_same_bank");
      end
      "slot_all_bank MRW+RD": begin
        d.act(A);
        d.gap(t("tRCD"));
        d.cyc(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, 'h20, 1), fy_dev_unit_driver::mk(CMD_RD, A));
        d.expect_here("slot_all_bank");
      end
      "slot_all_bank PDE+WR": begin
        d.act(A);
        d.gap(t("tRCD"));
        d.cyc(fy_dev_unit_driver::mk(CMD_PDE), fy_dev_unit_driver::mk(CMD_WR, A));
        d.expect_here("slot_all_bank");
      end
      "slot_all_bank PREAB+RD": begin
        d.act(A);
        d.gap(t("tRAS"));
        d.cyc(fy_dev_unit_driver::mk(CMD_PREAB), fy_dev_unit_driver::mk(CMD_RD, A));
        d.expect_here("slot_all_bank");
      end
      "wdata_missing": begin
        d.act(A);
        d.gap(t("tRCD"));
        d.auto_wdata = 1'b0;
        d.wr(A);
        d.nop();
        d.expect_here("wdata_missing");
        d.auto_wdata = 1'b1;
      end
      "wdata_spurious": begin
        d.wdata_next = 1'b1;
        d.nop();
        d.expect_here("wdata_spurious");
      end
      "wdata one cycle late": begin
        d.act(A);
        d.gap(t("tRCD"));
        d.auto_wdata = 1'b0;
        d.wr(A);
        d.nop();
        d.expect_here("wdata_missing");
        d.wdata_next = 1'b1;
        d.nop();
        d.expect_here("wdata_spurious");
        d.auto_wdata = 1'b1;
      end
      "fsp_value": begin
        d.mrw(cfg.fsp_mr_addr, 3);
        d.expect_here("fsp_value");
      end
      "phy_handshake": begin
        d.cyc();
        d.vif.req_type <= PHY_REQ_INIT;
        d.vif.req_sp <= 2'(Sp);
        d.vif.req <= 1'b1;
        d.mrw('h20, 1);
        d.expect_here("phy_handshake");
        d.wait_phy_ack(1'b1);
        d.clock_change(Sp);
        d.cyc();
        d.vif.req <= 1'b0;
        d.wait_phy_ack(1'b0);
      end
      default: $fatal(1, "no stream for %s", name);
    endcase
    end_case();
  endtask

  task state_cases();
    string names[$] = '{
        "bank_open ACT",
        "bank_open REFpb",
        "bank_closed RD",
        "bank_closed WR",
        "bank_closed PRE",
        "refab_open",
        "sre_open",
        "in_power_down",
        "in_self_refresh",
        "pdx_without_pde",
        "srx_without_sre",
        "bad_command",
        "slot_row",
        "slot_column",
        "both slots on two banks",
        "slot_same_bank PRE+RD",
        "slot_all_bank MRW+RD",
        "slot_all_bank PDE+WR",
        "slot_all_bank PREAB+RD",
        "wdata_missing",
        "wdata_spurious",
        "wdata one cycle late",
        "fsp_value",
        "phy_handshake"
    };
    foreach (names[i]) state_case(names[i]);
  endtask

  // SET POINTS AND HANDSHAKES
  task set_point_cases();
    // switch with its full tXSR, then one with the old table's count
    d.init(Sp);
    begin_case("switch SP1 to SP0 with tXSR of SP0");
    d.switch_to(0);
    d.act(A);
    end_case();

    d.init(Sp);
    begin_case("switch SP1 to SP0 with tXSR of SP1");
    d.switch_to(0, t("tXSR"));
    d.act(A);
    d.expect_here("tXSR");
    d.expect_here("tXSR_ns");
    end_case();

    d.init(Sp);
    begin_case("switch without the FSP MRW");
    d.switch_to(0, -1, -1);
    d.expect_at(d.h_srx, "wrong_sp");
    d.act(A);
    end_case();

    // The device prepared for SP2 needs 225 ns after SRX, more than 70 cycles
    // of SP0, so the first command is also early in absolute time.
    d.init(Sp);
    begin_case("switch with the FSP MRW naming SP2");
    d.switch_to(0, -1, 2);
    d.expect_at(d.h_srx, "wrong_sp");
    d.act(A);
    d.expect_here("tXSR_ns");
    end_case();

    d.init(Sp);
    begin_case("clock_change_early");
    d.one(CMD_SRE);
    d.gap(t("tSR"));
    d.clock_change(0);
    d.expect_at(d.clk_ack_cycle, "clock_change_early");
    end_case();

    d.init(Sp);
    begin_case("clock_stop_outside_sr");
    d.clock_stop(100);
    d.expect_at(d.clk_ack_cycle, "clock_stop_outside_sr");
    end_case();

    d.init(Sp);
    begin_case("phy_freq_outside_sr");
    d.phy_request(PHY_REQ_FREQ, Sp);
    d.expect_at(d.req_rise_cycle, "phy_freq_outside_sr");
    end_case();

    d.init(Sp);
    begin_case("phy_sp");
    d.asap(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, cfg.fsp_mr_addr, 2));
    d.asap(fy_dev_unit_driver::mk(CMD_SRE));
    d.phy_request(PHY_REQ_FREQ, 0, 2);
    d.expect_at(d.req_fall_cycle + longint'(d.phy.ack_delay_cycles), "phy_sp");
    end_case();

    d.init(Sp);
    begin_case("phy_protocol");
    d.asap(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, cfg.fsp_mr_addr, 0));
    d.asap(fy_dev_unit_driver::mk(CMD_SRE));
    d.cyc();
    d.vif.req_type <= PHY_REQ_FREQ;
    d.vif.req_sp <= 2'(Sp);
    d.vif.req <= 1'b1;
    d.nop();
    d.vif.req_sp <= 2'd0;
    d.expect_here("phy_protocol");
    d.wait_phy_ack(1'b1);
    d.clock_change(0);
    d.cyc();
    d.vif.req <= 1'b0;
    d.wait_phy_ack(1'b0);
    d.asap(fy_dev_unit_driver::mk(CMD_SRX));
    end_case();

    // absolute tXSR on a clock faster than its set point
    fast.init(2);
    begin_case("tXSR_ns at limit on a fast clock", fast);
    fast.one(CMD_SRE);
    fast.gap(fast.t(2, "tSR"));
    fast.one(CMD_SRX);
    fast.gap(72);
    fast.act(A);
    end_case(fast);

    fast.init(2);
    begin_case("tXSR_ns early on a fast clock", fast);
    fast.one(CMD_SRE);
    fast.gap(fast.t(2, "tSR"));
    fast.one(CMD_SRX);
    fast.gap(71);
    fast.act(A);
    fast.expect_here("tXSR_ns");
    end_case(fast);
    fast.dev.controller_reset();
  endtask

  // RULES ACROSS A SET-POINT CHANGE
  task cross_set_point_cases();
    timing_t     saved;
    longint      cycles;
    bit          reached;
    int unsigned checks;

    // SRX at SP0 comes fewer than tRFCab cycles of SP0 after the REFab, but
    // its tRFCab of SP2 has passed long before. SRX is driven directly because
    // the driver's own earliest issue counts raw cycles.
    d.init(2);
    checks = d.dev.n_time_checks;
    begin_case("tRFCab from SP2 to an SRX at SP0, in time");
    d.asap(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, cfg.fsp_mr_addr, 0));
    d.asap(fy_dev_unit_driver::mk(CMD_REFAB));
    d.asap(fy_dev_unit_driver::mk(CMD_SRE));
    d.phy_request(PHY_REQ_FREQ, 0);
    d.one(CMD_SRX);
    cycles = d.h_srx - d.h_refab;
    d.gap(d.t(0, "tXSR"));
    d.act(A);
    end_case();
    reached = cycles < d.t(0, "tRFCab") && d.dev.n_time_checks > checks;
    result($sformatf("REFab to SRX in fewer than tRFCab cycles of SP0 (%0d)", cycles), reached);

    // A longer tRFCab at SP0 outlasts the switch, so SRX at SP2 is early in
    // absolute time while more than tRFCab cycles of SP2 follow the REFab.
    saved = cfg.timing[0];
    cfg.timing[0].t_rfcab = 160;
    d.init(0);
    checks = d.dev.n_time_checks;
    begin_case("tRFCab from SP0 to an SRX at SP2, early");
    d.asap(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, cfg.fsp_mr_addr, 2));
    d.asap(fy_dev_unit_driver::mk(CMD_REFAB));
    d.one(CMD_SRE);
    d.expect_here("tRFCab");
    d.phy_request(PHY_REQ_FREQ, 2);
    d.one(CMD_SRX);
    d.expect_here("tRFCab");
    cycles = d.h_srx - d.h_refab;
    end_case();
    cfg.timing[0] = saved;
    reached = cycles >= d.t(2, "tRFCab") && d.dev.n_time_checks > checks;
    result($sformatf("REFab to SRX in tRFCab cycles of SP2 or more (%0d)", cycles), reached);
  endtask

  // REFRESH DEADLINE
  // Banks other than skip are refreshed in turn, one each tREFIpb, up to the
  // cycle before until_cycle. The credit stays near zero, so only the bank
  // left out can miss its deadline.
  task refresh_others(int skip, longint until_cycle, inout int bank, inout longint next);
    phy_cmd_t c;
    while (d.last_cycle + 1 < until_cycle) begin
      c = fy_dev_unit_driver::mk(CMD_REFPB, bank);
      if (d.last_cycle + 1 >= next && d.earliest(c) <= d.last_cycle + 1) begin
        d.cyc(c);
        next += t("tREFIpb");
        bank = (bank + 1) % NUM_BANKS;
        if (bank == skip) bank = (bank + 1) % NUM_BANKS;
      end else begin
        d.cyc();
      end
    end
  endtask

  task refresh_cases();
    longint limit = longint'(33 * t("tREFIpb"));
    longint owed_limit = longint'(9 * t("tREFIpb"));
    longint start;
    longint used;
    longint next;
    longint cycles;
    int bank;
    real counted;

    for (int i = 0; i < 2; i++) begin
      bit late = (i == 1);
      d.init(Sp);
      begin_case($sformatf("refresh deadline %s", late ? "missed by one cycle" : "met at the limit"
                 ));
      start = d.h_refab;
      bank = 0;
      next = start + t("tREFIpb");
      refresh_others(15, start + limit + longint'(late), bank, next);
      if (late) begin
        d.nop();
        d.expect_here("refresh_deadline");
      end else begin
        d.refpb(15);
      end
      end_case();
    end

    // Time in self-refresh is not counted, here with the clock stopped for
    // longer than the whole limit.
    for (int i = 0; i < 2; i++) begin
      bit late = (i == 1);
      d.init(Sp);
      begin_case($sformatf(
                 "refresh deadline across self-refresh %s",
                 late ? "missed by one cycle" : "met at the limit"
                 ));
      start = d.h_refab;
      bank = 0;
      next = start + t("tREFIpb");
      refresh_others(15, start + 200, bank, next);
      d.asap(fy_dev_unit_driver::mk(CMD_SRE));
      used = d.h_sre - start;
      d.gap(t("tSR"));
      d.clock_stop(12000);
      d.asap(fy_dev_unit_driver::mk(CMD_SRX));
      next = d.h_srx + t("tXSR");
      refresh_others(15, d.h_srx + limit - used + longint'(late), bank, next);
      if (late) begin
        d.nop();
        d.expect_here("refresh_deadline");
      end else begin
        d.refpb(15);
      end
      end_case();
    end

    // Postpone limit: eight owed plus the interval the credit has not yet
    // counted, from the REFab of initialization.
    for (int i = 0; i < 2; i++) begin
      bit late = (i == 1);
      d.init(Sp);
      begin_case($sformatf("refresh credit %s", late ? "missed by one cycle" : "met at the limit"));
      start = d.h_refab;
      while (d.last_cycle + 1 < start + owed_limit + longint'(late)) d.cyc();
      if (late) begin
        d.nop();
        d.expect_here("refresh_postponed");
      end else begin
        d.refpb(0);
      end
      end_case();
    end

    // A REFab takes a round of sixteen but leaves no more than eight pulled in.
    for (int i = 0; i < 2; i++) begin
      bit late = (i == 1);
      d.init(Sp);
      begin_case($sformatf(
                 "refresh credit after a REFab with three owed %s",
                 late ? "missed by one cycle" : "met at the limit"
                 ));
      d.gap(3 * t("tREFIpb"));
      d.refab();
      start = d.h_refab;
      while (d.last_cycle + 1 < start + longint'(17 * t("tREFIpb")) + longint'(late)) d.cyc();
      if (late) begin
        d.nop();
        d.expect_here("refresh_postponed");
      end else begin
        d.refpb(0);
      end
      end_case();
    end

    // The count runs on in power-down.
    for (int i = 0; i < 2; i++) begin
      bit late = (i == 1);
      d.init(Sp);
      begin_case($sformatf(
                 "refresh credit in power-down %s", late ? "missed by one cycle" : "met at the limit"
                 ));
      start = d.h_refab;
      d.gap(t("tRFCab"));
      d.one(CMD_PDE);
      if (late) begin
        while (d.last_cycle + 1 < start + owed_limit + 1) d.cyc();
        d.nop();
        d.expect_here("refresh_postponed");
        d.one(CMD_PDX);
      end else begin
        while (d.last_cycle + 1 < start + owed_limit - t("tXP")) d.cyc();
        d.one(CMD_PDX);
        d.gap(t("tXP"));
        d.refpb(0);
      end
      end_case();
    end

    // Across a switch from SP1 to SP0 the count goes on in absolute time,
    // at the interval of each set point and without the self-refresh between.
    for (int i = 0; i < 2; i++) begin
      bit late = (i == 1);
      d.init(Sp);
      begin_case($sformatf(
                 "refresh credit across a switch %s", late ? "missed by one cycle" : "met at the limit"
                 ));
      start = d.h_refab;
      d.gap(4 * t("tREFIpb"));
      d.switch_to(0);
      counted = real'(d.h_sre - start) / real'(t("tREFIpb"));
      cycles = longint'($floor((9.0 - counted) * real'(d.t(0, "tREFIpb")) + 1.0e-6));
      while (d.last_cycle + 1 < d.h_srx + cycles + longint'(late)) d.cyc();
      if (late) begin
        d.nop();
        d.expect_here("refresh_postponed");
      end else begin
        d.refpb(0);
      end
      end_case();
    end
  endtask

  // REFRESH AMONG THE MRW ENTRIES OF A SWITCH
  task switch_refresh_cases();
    d.init(Sp);
    begin_case("refresh_in_switch: REFpb between two MRW entries");
    d.asap(fy_dev_unit_driver::mk(CMD_PREAB));
    d.asap(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, 'h20, 1));
    d.asap(fy_dev_unit_driver::mk(CMD_REFPB, 0));
    d.asap(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, 'h21, 1));
    d.expect_here("refresh_in_switch");
    end_case();

    d.init(Sp);
    begin_case("refresh_in_switch: REFpb after PREAB, before the first MRW entry");
    d.asap(fy_dev_unit_driver::mk(CMD_PREAB));
    d.asap(fy_dev_unit_driver::mk(CMD_REFPB, 0));
    d.asap(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, 'h20, 1));
    d.expect_here("refresh_in_switch");
    end_case();

    d.init(Sp);
    begin_case("refresh_in_switch: REFpb after SRX, before an AFTER entry");
    d.switch_to(0);
    d.asap(fy_dev_unit_driver::mk(CMD_REFPB, 0));
    d.asap(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, 'h20, 1));
    d.expect_here("refresh_in_switch");
    end_case();

    // Seven owed is within the slack of the postpone limit.
    d.init(Sp);
    begin_case("REFpb between two MRW entries with seven owed");
    d.gap(7 * t("tREFIpb"));
    d.asap(fy_dev_unit_driver::mk(CMD_PREAB));
    d.asap(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, 'h20, 1));
    d.asap(fy_dev_unit_driver::mk(CMD_REFPB, 0));
    d.asap(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, 'h21, 1));
    end_case();

    // Refreshes pulled in after the PREAB of a power-down entry are legal,
    // and the PDE ends the window.
    d.init(Sp);
    begin_case("REFpb after PREAB and before PDE, MRW after PDX");
    d.asap(fy_dev_unit_driver::mk(CMD_PREAB));
    d.asap(fy_dev_unit_driver::mk(CMD_REFPB, 0));
    d.asap(fy_dev_unit_driver::mk(CMD_PDE));
    d.asap(fy_dev_unit_driver::mk(CMD_PDX));
    d.asap(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, 'h20, 1));
    end_case();

    // Settling before the PREAB is not in the window.
    d.init(Sp);
    begin_case("REFpb before PREAB and MRW entries");
    d.asap(fy_dev_unit_driver::mk(CMD_REFPB, 0));
    d.asap(fy_dev_unit_driver::mk(CMD_REFPB, 1));
    d.asap(fy_dev_unit_driver::mk(CMD_PREAB));
    d.asap(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, 'h20, 1));
    d.asap(fy_dev_unit_driver::mk(CMD_MRW, 0, 0, 0, 'h21, 1));
    end_case();
  endtask

  // PHY MODEL
  task phy_cases();
    int unsigned errors;
    int unsigned reads;
    longint first;
    longint req_cycle;
    longint ack_cycle;

    // data and strobes through the device, with the latency changed
    reads = d.reads_checked;
    d.init(Sp);
    begin_case("write then read with strobes, latency 8 and 3");
    d.act(A);
    d.gap(t("tRRD"));
    d.act(B);
    d.gap(t("tRCD"));
    for (int i = 0; i < 4; i++) begin
      d.asap(fy_dev_unit_driver::mk(CMD_WR, A, 0, i));
      d.asap(fy_dev_unit_driver::mk(CMD_WR, B, 0, i));
    end
    for (int i = 0; i < 4; i++) begin
      d.asap(fy_dev_unit_driver::mk(CMD_RD, A, 0, i));
      d.asap(fy_dev_unit_driver::mk(CMD_RD, B, 0, 3 - i));
    end
    d.asap(fy_dev_unit_driver::mk(CMD_RD, A, 0, 9));
    d.nop(longint'(cfg.rd_latency) + 2);
    cfg.rd_latency = 3;
    d.asap(fy_dev_unit_driver::mk(CMD_WR, A, 0, 0));
    d.asap(fy_dev_unit_driver::mk(CMD_RD, B, 0, 0));
    d.asap(fy_dev_unit_driver::mk(CMD_RD, A, 0, 0));
    d.nop(6);
    cfg.rd_latency = 8;
    end_case();
    result("read bursts returned", d.rd_expect.size() == 0 && d.reads_checked - reads == 11);

    // storage cleared by INIT
    d.init(Sp);
    begin_case("INIT clears the storage");
    d.act(A);
    d.gap(t("tRCD"));
    d.wr(A, 5);
    d.nop(t("tWTR"));
    d.rd(A, 5);
    d.nop(longint'(cfg.rd_latency) + 2);
    d.init(Sp);
    d.act(A);
    d.gap(t("tRCD"));
    d.rd(A, 5);
    d.nop(longint'(cfg.rd_latency) + 2);
    end_case();

    // INIT with a burst in flight, then a command in the first cycle after it
    d.init(Sp);
    begin_case("INIT in mid-traffic, MRW in the first cycle after it");
    d.act(A);
    d.gap(t("tRCD"));
    d.wr(A, 3);
    d.asap(fy_dev_unit_driver::mk(CMD_RD, A, 0, 3));
    d.rd_expect.delete();
    d.cyc();
    d.vif.req_type <= PHY_REQ_INIT;
    d.vif.req_sp <= 2'(Sp);
    d.vif.req <= 1'b1;
    d.wait_phy_ack(1'b1);
    d.clock_change(Sp);
    d.cyc();
    d.vif.req <= 1'b0;
    first = d.last_cycle + longint'(d.phy.ack_delay_cycles) + 1;
    d.nop(longint'(d.phy.ack_delay_cycles));
    d.forget();
    d.mrw(cfg.fsp_mr_addr, Sp);
    result("MRW placed in the first cycle with the PHY acknowledge low", d.last_cycle == first);
    d.gap(t("tMRD"));
    d.refab();
    d.gap(t("tRFCab"));
    d.act(A);
    d.gap(t("tRCD"));
    d.rd(A, 3);
    d.nop(longint'(cfg.rd_latency) + 2);
    end_case();

    // directed error on the second of three reads
    d.init(Sp);
    begin_case("directed read error");
    errors = d.errors_seen;
    d.act(A);
    d.gap(t("tRCD"));
    d.inject(2);
    for (int i = 0; i < 3; i++) d.asap(fy_dev_unit_driver::mk(CMD_RD, A, 0, i));
    d.nop(longint'(cfg.rd_latency) + 2);
    end_case();
    result("directed read error count", d.errors_seen - errors == 1);

    // random errors at a quarter of the reads
    d.init(Sp);
    begin_case("random read errors at 250000 ppm");
    errors = d.errors_seen;
    cfg.err_rate_ppm = 250_000;
    d.random_errors = 1'b1;
    d.act(A);
    d.gap(t("tRRD"));
    d.act(B);
    d.gap(t("tRCD"));
    // A REFpb to a closed bank every 32 reads keeps the credit within its limit
    for (int i = 0; i < 200; i++) begin
      d.asap(fy_dev_unit_driver::mk(CMD_RD, i[0] ? B : A, 0, i % 64));
      if (i % 32 == 31) d.asap(fy_dev_unit_driver::mk(CMD_REFPB, 1 + (i / 32) % 3));
    end
    d.nop(longint'(cfg.rd_latency) + 2);
    cfg.err_rate_ppm = 0;
    d.random_errors  = 1'b0;
    end_case();
    result($sformatf("random read error count %0d of 200 within 25 to 75", d.errors_seen - errors),
           d.errors_seen - errors >= 25 && d.errors_seen - errors <= 75);

    // acknowledge delay of the PHY request
    d.init(Sp);
    for (int delay = 2; delay <= 4; delay += 2) begin
      d.phy.ack_delay_cycles = delay;
      d.one(CMD_SRE);
      d.gap(t("tSR"));
      d.cyc();
      d.vif.req_type <= PHY_REQ_FREQ;
      d.vif.req_sp <= 2'(Sp);
      d.vif.req <= 1'b1;
      req_cycle = d.last_cycle;
      d.wait_phy_ack(1'b1);
      ack_cycle = d.last_cycle - 1;
      result(
          $sformatf(
          "PHY ack seen %0d cycles after the request with delay %0d", ack_cycle - req_cycle, delay),
          ack_cycle - req_cycle == longint'(delay) + 1);
      d.clock_change(Sp);
      d.cyc();
      d.vif.req <= 1'b0;
      d.wait_phy_ack(1'b0);
      d.asap(fy_dev_unit_driver::mk(CMD_SRX));
      d.gap(t("tXSR"));
    end

    // utilization over a stream with a column command every tCCD_S cycles
    d.init(Sp);
    begin_case("utilization");
    d.act(A);
    d.gap(t("tRRD"));
    d.act(B);
    d.gap(t("tRCD"));
    first = d.last_cycle + 1;
    for (int i = 0; i < 10; i++) begin
      d.rd(A, i);
      d.gap(t("tCCD_S"));
      d.rd(B, i);
      d.gap(t("tCCD_S"));
    end
    d.nop(longint'(cfg.rd_latency) + 2);
    end_case();
    result($sformatf("utilization %0.3f over 40 cycles", d.dev.utilization(first, first + 40)),
           d.dev.utilization(first, first + 40) == 0.5);
    result("utilization over 80 cycles", d.dev.utilization(first, first + 80) == 0.25);

    // A controller reset drops bursts in flight, cuts off write data and
    // drops a PHY request before its acknowledge, and the refresh deadline
    // stops until the next INIT.
    d.init(Sp);
    begin_case("controller_reset");
    d.act(A);
    d.gap(t("tRCD"));
    d.rd(A);
    d.gap(t("tRTW"));
    d.auto_wdata = 1'b0;
    d.wr(A, 1);
    d.dev.controller_reset();
    d.rd_expect.delete();
    d.auto_wdata = 1'b1;
    d.asap(fy_dev_unit_driver::mk(CMD_PREAB));
    d.asap(fy_dev_unit_driver::mk(CMD_SRE));
    d.cyc();
    d.vif.req_type <= PHY_REQ_FREQ;
    d.vif.req_sp <= 2'(Sp);
    d.vif.req <= 1'b1;
    d.cyc();
    d.vif.req <= 1'b0;
    d.nop(33 * t("tREFIpb") + 10);
    end_case();
  endtask

  // LEGAL STREAMS
  // Random traffic at the earliest legal cycles, with per-bank refresh every
  // tREFIpb in turn.
  task traffic(int ops);
    for (int i = 0; i < ops; i++) begin
      int b = $urandom_range(NUM_BANKS - 1);
      int pick = $urandom_range(99);
      if (d.last_cycle >= next_refresh) begin
        if (d.open_of[refresh_bank]) d.asap(fy_dev_unit_driver::mk(CMD_PRE, refresh_bank));
        d.asap(fy_dev_unit_driver::mk(CMD_REFPB, refresh_bank));
        refresh_bank = (refresh_bank + 1) % NUM_BANKS;
        next_refresh += longint'(d.t(int'(d.cvif.cur_sp), "tREFIpb"));
      end
      if (!d.open_of[b]) d.asap(fy_dev_unit_driver::mk(CMD_ACT, b, $urandom_range(3)));
      else if (pick < 10) d.asap(fy_dev_unit_driver::mk(CMD_PRE, b));
      else if (pick < 55) d.asap(fy_dev_unit_driver::mk(CMD_WR, b, 0, $urandom_range(7)));
      else d.asap(fy_dev_unit_driver::mk(CMD_RD, b, 0, $urandom_range(7)));
    end
  endtask

  // Every bank is refreshed once self-refresh ends, because the round robin
  // alone leaves too little margin across a switch.
  task restart_refresh();
    if (d.h_srx > d.h_refab && d.h_srx > d.h_refpb) d.asap(fy_dev_unit_driver::mk(CMD_REFAB));
    next_refresh = d.last_cycle + longint'(d.t(int'(d.cvif.cur_sp), "tREFIpb"));
  endtask

  task legal_stream();
    int unsigned reads = d.reads_checked;
    d.init(2);
    begin_case("legal stream: init, traffic, power-down, switches, clock stop");
    refresh_bank = 0;
    restart_refresh();
    traffic(300);

    d.asap(fy_dev_unit_driver::mk(CMD_PDE));
    d.gap(t("tCKE") + 20);
    d.asap(fy_dev_unit_driver::mk(CMD_PDX));
    traffic(100);

    d.switch_to(0);
    restart_refresh();
    traffic(400);

    d.switch_to(1);
    restart_refresh();
    traffic(200);

    d.asap(fy_dev_unit_driver::mk(CMD_PREAB));
    d.asap(fy_dev_unit_driver::mk(CMD_SRE));
    d.gap(t("tSR"));
    d.clock_stop(2000);
    d.asap(fy_dev_unit_driver::mk(CMD_SRX));
    d.gap(t("tXSR"));
    restart_refresh();
    traffic(200);

    d.switch_to(2);
    restart_refresh();
    traffic(200);
    d.nop(longint'(cfg.rd_latency) + 2);
    end_case();
    result($sformatf("legal stream returned %0d reads", d.reads_checked - reads),
           d.reads_checked - reads > 200 && d.rd_expect.size() == 0);
  endtask

  // Violations outside the cases, during INITs and switches, would not be
  // seen by any case.
  function void check_totals();
    foreach (expected_total[x]) begin
      result($sformatf("%s: %0d violations, all of them expected", x.name, x.dev.violations),
             x.dev.violations == expected_total[x]);
    end
  endfunction

  // ALL
  task run();
    cfg.timing[Sp] = checking_table();

    begin_case("not_initialized");
    d.act(A);
    d.expect_here("not_initialized");
    end_case();

    legal_stream();
    timing_cases();
    state_cases();
    set_point_cases();
    cross_set_point_cases();
    refresh_cases();
    switch_refresh_cases();
    phy_cases();
  endtask

endclass
