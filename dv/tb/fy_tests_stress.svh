// RANDOM CONFIGURATION UNDER RANDOM TRAFFIC
// One seed draws the timing tables, the MRW tables, the boot set point, the
// address hash, the port regions, the QoS and scheduler registers and the PHY
// read latency, and then runs mixed traffic on every port while a control
// thread switches set points, enters self-refresh, pauses the traffic for
// power-down, moves regions, injects read errors, rewrites registers and
// reads status and counters over APB. The scoreboard compares every read
// beat and the device model checks every timing rule and refresh deadline.
// A drawn table whose waits would make some switch span more than the 14
// refresh intervals the settle rule supports is cut down, tXSR first. A few
// switches are made past that bound on purpose, by a target MRW table with
// long delays for that one request, and must be refused.
//
// Traffic kinds per port:
//   pool   random bursts of every type over the shared pages,
//   hot    one or two beats, any size, on a few blocks that every port
//          reads and writes,
//   edge   INCR bursts that end exactly at a 4 KB boundary, some unaligned,
//   wrap   WRAP bursts of every size,
//   long   INCR bursts of up to 256 beats.
// AXI4 bursts never cross a 4 KB boundary and regions are whole 4 KB pages,
// so no burst crosses a region. A region fault inside a burst comes from the
// region moves, and the pool holds neighbouring pages, so consecutive
// bursts cross from one page, bank and channel into the next.
class fy_test_stress extends fy_test_feature;
  localparam logic [11:0] REG_RT_PREFETCH = 12'h034;
  localparam logic [11:0] REG_RT_LIMIT = 12'h03C;
  localparam logic [31:0] STATUS_WM_TIMEOUT = 32'h80;
  localparam int NumTimingFields = 21;

  // RUN SETTINGS
  bit credit_case = 0;  // the recorded tables of stress-refresh-credit
  bit watermark_refusals = 0;  // stress-watermark draws refused WATERMARK writes too
  int unsigned per_port = 350;
  int unsigned min_tras = 0;  // lowest tRAS drawn, +min_tras
  bit events_on = 1;
  int boot_sp;
  bit hash;
  bit drain;
  int read_pct;
  int kind_weight[5];  // pool, hot, edge, wrap, long
  int id_mode[MAX_PORTS];
  int depth[MAX_PORTS];

  // ADDRESSES
  logic [AXI_ADDR_W-1:0] pages[$];
  logic [AXI_ADDR_W-1:0] hot_pages[$];
  logic [AXI_ADDR_W-1:0] hot_blocks[$];
  logic [19:0] toggle_page[MAX_PORTS];
  bit toggle_allow[MAX_PORTS];
  bit regions_used;

  // REGISTER SHADOW
  logic [31:0] shadow[logic [11:0]];

  // CHECK STATE
  fy_test_counters counter_check;
  int expected_sp;
  time sp_left_at[NUM_SP];
  longint unsigned err_total_seen[NUM_CHANNELS];
  longint unsigned error_due[NUM_CHANNELS];  // return number of the last injected error
  int unsigned injected;
  bit hold_traffic;
  bit traffic_done;
  int running_ports;
  bit control_running;

  // COUNTS
  int unsigned n_kind[5];
  int unsigned n_narrow[2];  // read, write bursts below 32 bytes a beat
  int unsigned n_unaligned;
  int unsigned n_fixed;
  int unsigned n_wrap;
  int unsigned n_switch;
  int unsigned n_self_refresh;
  int unsigned n_quiet;
  int unsigned n_quiet_entered;
  int unsigned n_qos;
  int unsigned n_toggle;
  int unsigned n_snapshot;
  int unsigned n_sweep;
  int unsigned n_reprogram;
  int unsigned n_wm_checked;
  int unsigned n_wm_refused;
  int unsigned n_refused_tried;
  bit refused_forced;
  fy_switch_refusal refusal;
  fy_axi_txn hot_reads[$];

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 300;
    void'($value$plusargs("txns=%d", per_port));
    void'($value$plusargs("min_tras=%d", min_tras));
    if ($test$plusargs("no_events")) events_on = 0;
    injected = 0;
    hold_traffic = 0;
    traffic_done = 0;
    regions_used = 0;
    foreach (n_kind[k]) n_kind[k] = 0;
    n_narrow = '{0, 0};
    n_unaligned = 0;
    n_fixed = 0;
    n_wrap = 0;
    n_switch = 0;
    n_self_refresh = 0;
    n_quiet = 0;
    n_quiet_entered = 0;
    n_qos = 0;
    n_toggle = 0;
    n_snapshot = 0;
    n_sweep = 0;
    n_reprogram = 0;
    n_wm_checked = 0;
    n_wm_refused = 0;
    n_refused_tried = 0;
    refused_forced = 0;
    foreach (sp_left_at[sp]) sp_left_at[sp] = 0;
  endfunction

  // TIMING TABLE FIELDS
  static function int unsigned timing_field(timing_t t, int k);
    case (k)
      0: return t.t_rcd;
      1: return t.t_rp;
      2: return t.t_ras;
      3: return t.t_rtp;
      4: return t.t_wr;
      5: return t.t_rrd;
      6: return t.t_faw;
      7: return t.t_ccd_s;
      8: return t.t_ccd_l;
      9: return t.t_wtr;
      10: return t.t_rtw;
      11: return t.t_rfcpb;
      12: return t.t_rfcab;
      13: return t.t_pbr2pbr;
      14: return t.t_mrw;
      15: return t.t_mrd;
      16: return t.t_xp;
      17: return t.t_cke;
      18: return t.t_xsr;
      19: return t.t_sr;
      default: return t.t_refipb;
    endcase
  endfunction

  static function timing_t with_field(timing_t t, int k, int unsigned value);
    case (k)
      0: t.t_rcd = TIMER_W'(value);
      1: t.t_rp = TIMER_W'(value);
      2: t.t_ras = TIMER_W'(value);
      3: t.t_rtp = TIMER_W'(value);
      4: t.t_wr = TIMER_W'(value);
      5: t.t_rrd = TIMER_W'(value);
      6: t.t_faw = TIMER_W'(value);
      7: t.t_ccd_s = TIMER_W'(value);
      8: t.t_ccd_l = TIMER_W'(value);
      9: t.t_wtr = TIMER_W'(value);
      10: t.t_rtw = TIMER_W'(value);
      11: t.t_rfcpb = TIMER_W'(value);
      12: t.t_rfcab = TIMER_W'(value);
      13: t.t_pbr2pbr = TIMER_W'(value);
      14: t.t_mrw = TIMER_W'(value);
      15: t.t_mrd = TIMER_W'(value);
      16: t.t_xp = TIMER_W'(value);
      17: t.t_cke = TIMER_W'(value);
      18: t.t_xsr = TIMER_W'(value);
      19: t.t_sr = TIMER_W'(value);
      default: t.t_refipb = REFI_W'(value);
    endcase
    return t;
  endfunction

  // One table of sp. Each parameter is 0, small, or from half to twice its
  // reset value. tREFIpb is given, and the refresh parameters are kept within
  // it so that every refresh deadline can be met: tRFCpb and tpbR2pbR at
  // most half of tREFIpb, tRFCab at most tREFIpb.
  static function timing_t random_timing(int sp, int unsigned refipb, int unsigned min_tras);
    timing_t defaults;
    timing_t t;
    int unsigned value;
    int unsigned base;
    defaults = fy_dev_cfg::default_timing(sp);
    t = defaults;
    for (int k = 0; k < NumTimingFields - 1; k++) begin
      base = timing_field(defaults, k);
      case ($urandom % 10)
        0: value = 0;
        1: value = fy_urand_range(1, 3);
        default: value = fy_urand_range((base + 1) / 2, 2 * base);
      endcase
      t = with_field(t, k, value > 255 ? 255 : value);
    end
    t.t_refipb = REFI_W'(refipb);
    if (t.t_ras < min_tras) t.t_ras = TIMER_W'(min_tras);
    if (int'(t.t_rfcpb) > refipb / 2) t.t_rfcpb = TIMER_W'(refipb / 2);
    if (int'(t.t_pbr2pbr) > refipb / 2) t.t_pbr2pbr = TIMER_W'(refipb / 2);
    if (int'(t.t_rfcab) > refipb) t.t_rfcab = TIMER_W'(refipb > 255 ? 255 : refipb);
    return t;
  endfunction

  // tREFIpb keeps one length in time across the set points, as a real device
  // has, because the refresh credit is carried across a switch unconverted.
  // +default_timing keeps the reset tables, and +t<k>_sp<n>=<cycles> sets
  // field k (register offset / 4) of the table of SPn, to narrow down a
  // failure.
  function void randomize_timing();
    int unsigned percent;
    int unsigned refipb;
    int unsigned value;
    percent = fy_urand_range(70, 160);
    for (int sp = 0; sp < NUM_SP; sp++) begin
      refipb = (int'(fy_dev_cfg::default_timing(sp).t_refipb) * percent + 50) / 100;
      if (refipb < 8) refipb = 8;
      env.dev_cfg.timing[sp] = random_timing(sp, refipb, min_tras);
      if ($test$plusargs("default_timing")) env.dev_cfg.timing[sp] = fy_dev_cfg::default_timing(sp);
      for (int k = 0; k < NumTimingFields; k++) begin
        if ($value$plusargs($sformatf("t%0d_sp%0d=%%d", k, sp), value)) begin
          env.dev_cfg.timing[sp] = with_field(env.dev_cfg.timing[sp], k, value);
        end
      end
    end
  endfunction

  // SWITCH BOUND
  // The MRW table of sp as last written.
  function void shadow_mrw(int sp, output fy_mrw_words_t words);
    logic [11:0] addr;
    foreach (words[k]) begin
      addr = REG_MRW_BASE + 12'(sp * 'h40 + 4 * k);
      words[k] = shadow.exists(addr) ? shadow[addr] : '0;
    end
  endfunction

  // A delay of 0 counts as 1 here, which errs towards cutting a draw down.
  function int unsigned switch_intervals(int a, int b);
    fy_mrw_words_t words;
    if (a == b) return fy_switch_bound::self_refresh_span(env.dev_cfg.timing[a]);
    shadow_mrw(b, words);
    return fy_switch_bound::span(env.dev_cfg.timing[a], env.dev_cfg.timing[b], words);
  endfunction

  static function bit table_legal(timing_t t);
    return fy_switch_bound::table_legal(t);
  endfunction

  // The fields that give W their longest value, shortened by a quarter.
  // tRAS stays at +min_tras.
  function timing_t shorten_longest_wait(timing_t t);
    int unsigned longest;
    longest = fy_switch_bound::longest_wait(t);
    if (t.t_rfcab == longest) t.t_rfcab = TIMER_W'(longest * 3 / 4);
    if (t.t_rfcpb == longest) t.t_rfcpb = TIMER_W'(longest * 3 / 4);
    if (t.t_pbr2pbr == longest) t.t_pbr2pbr = TIMER_W'(longest * 3 / 4);
    if (t.t_ras == longest && longest * 3 / 4 >= min_tras) t.t_ras = TIMER_W'(longest * 3 / 4);
    if (t.t_rtp == longest) t.t_rtp = TIMER_W'(longest * 3 / 4);
    if (t.t_wr == longest) t.t_wr = TIMER_W'(longest * 3 / 4);
    if (t.t_xp == longest) t.t_xp = TIMER_W'(longest * 3 / 4);
    return t;
  endfunction

  // Worst pair of set points against the supported bound of 14. Only the
  // table of sp is changed, tXSR first and then W and tRP, until every switch
  // into and out of it and its own self-refresh entry is supported.
  function void keep_switches_supported(int sp);
    int unsigned worst;
    int into;
    timing_t t;
    timing_t shorter;
    for (int round = 0; round < 64; round++) begin
      worst = 0;
      into = 1;
      for (int other = 0; other < NUM_SP; other++) begin
        if (switch_intervals(other, sp) > worst) begin
          worst = switch_intervals(other, sp);
          into  = 1;
        end
        if (switch_intervals(sp, other) > worst) begin
          worst = switch_intervals(sp, other);
          into  = 0;
        end
      end
      t = env.dev_cfg.timing[sp];
      if (worst <= fy_switch_bound::Supported && table_legal(t)) return;
      shorter = shorten_longest_wait(t);
      if ((into || !table_legal(t)) && t.t_xsr > 1) t.t_xsr = TIMER_W'(t.t_xsr * 3 / 4);
      else if (shorter != t) t = shorter;
      else if (t.t_rp > 1) t.t_rp = TIMER_W'(t.t_rp * 3 / 4);
      else if (t.t_xsr > 1) t.t_xsr = TIMER_W'(t.t_xsr * 3 / 4);
      else break;
      env.dev_cfg.timing[sp] = t;
    end
    fy_tb_log::error("stress", $sformatf("no supported table found for SP%0d", sp));
  endfunction

  // Tables that seed 1 drew when a switch from SP2 to SP1 left channel 1
  // owing more than eight refreshes (tXSR 62 and tREFIpb 32 at SP1). They are
  // set by name, so later changes to the draw order keep the case.
  function void set_credit_tables();
    int unsigned recorded[NUM_SP][NumTimingFields] = '{
        '{6, 5, 20, 2, 11, 3, 13, 0, 1, 4, 8, 32, 64, 0, 0, 10, 0, 3, 0, 0, 64},
        '{2, 5, 12, 2, 0, 2, 2, 2, 2, 4, 5, 16, 32, 16, 2, 5, 0, 3, 62, 5, 32},
        '{3, 1, 8, 2, 8, 2, 0, 2, 2, 1, 4, 6, 16, 8, 0, 4, 1, 1, 23, 3, 16}
    };
    for (int sp = 0; sp < NUM_SP; sp++) begin
      for (int k = 0; k < NumTimingFields; k++) begin
        env.dev_cfg.timing[sp] = with_field(env.dev_cfg.timing[sp], k, recorded[sp][k]);
      end
    end
  endfunction

  function string describe_timing(timing_t t);
    string text;
    text = "";
    for (int k = 0; k < NumTimingFields; k++) text = {text, $sformatf(" %0d", timing_field(t, k))};
    return text;
  endfunction

  // REGISTERS
  task write_reg(logic [11:0] addr, logic [31:0] value, bit expect_error = 0);
    env.reg_write(addr, value, expect_error);
    if (!expect_error) shadow[addr] = value;
  endtask

  // MRW table of sp: the set point entry that the device needs, and up to
  // three entries to other mode registers, before or after the clock change.
  // Delays stay short, because refresh waits while the table runs.
  task program_mrw_table(int sp);
    int fsp_index;
    int others;
    int index;
    logic [31:0] entry;
    logic [7:0] addr;
    fsp_index = $urandom % MRW_ENTRIES;
    others = $urandom % 4;
    for (int k = 0; k < MRW_ENTRIES; k++) begin
      entry = '0;
      if (k == fsp_index) begin
        entry = {1'b1, 1'b0, 6'd0, 8'(fy_urand_range(0, 12)), 8'(sp), 8'(env.dev_cfg.fsp_mr_addr)};
      end else if (others > 0 && $urandom % 2 == 0) begin
        others--;
        do addr = 8'($urandom); while (addr == 8'(env.dev_cfg.fsp_mr_addr));
        entry = {1'b1, 1'($urandom), 6'd0, 8'(fy_urand_range(0, 12)), 8'($urandom), addr};
      end
      index = sp * 'h40 + 4 * k;
      write_reg(REG_MRW_BASE + 12'(index), entry);
    end
  endtask

  // A rising tREFIpb is written before tXSR and a falling one after it, so
  // no write leaves the table between them outside the range the registers
  // accept.
  task program_timing_table(int sp);
    logic [11:0] refi_addr;
    bit refi_first;
    refi_addr = REG_TIMING_BASE + 12'(sp * 'h80 + 4 * 20);
    refi_first = !shadow.exists(refi_addr) ||
        shadow[refi_addr] <= 32'(env.dev_cfg.timing[sp].t_refipb);
    if (refi_first) write_reg(refi_addr, 32'(env.dev_cfg.timing[sp].t_refipb));
    for (int k = 0; k < NumTimingFields - 1; k++) begin
      write_reg(REG_TIMING_BASE + 12'(sp * 'h80 + 4 * k), 32'(timing_field(env.dev_cfg.timing[sp], k
                )));
    end
    if (!refi_first) write_reg(refi_addr, 32'(env.dev_cfg.timing[sp].t_refipb));
  endtask

  // Reset release and initialization as env.bringup, with the drawn tables,
  // boot set point and hash.
  task stress_bringup();
    logic [31:0] value;
    env.rst_vif.cresetn = 1'b0;
    env.apb_vif.presetn = 1'b0;
    for (int port = 0; port < env.num_ports; port++) env.axi_vif[port].aresetn = 1'b0;
    #200ns;
    env.apb_vif.presetn = 1'b1;
    for (int port = 0; port < env.num_ports; port++) env.axi_vif[port].aresetn = 1'b1;
    env.rst_vif.cresetn = 1'b1;
    #100ns;
    for (int sp = 0; sp < NUM_SP; sp++) begin
      program_timing_table(sp);
      program_mrw_table(sp);
    end
    for (int sp = 0; sp < NUM_SP; sp++) begin
      timing_t drawn;
      drawn = env.dev_cfg.timing[sp];
      keep_switches_supported(sp);
      if (env.dev_cfg.timing[sp] != drawn) begin
        program_timing_table(sp);
        fy_tb_log::info("stress", $sformatf(
                        "SP%0d timing kept within the switch bound:%s", sp, describe_timing(
                        env.dev_cfg.timing[sp])));
      end
    end
    for (int a = 0; a < NUM_SP; a++) begin
      for (int b = 0; b < NUM_SP; b++) begin
        fy_tb_log::info("stress", $sformatf(
                        "switch SP%0d to SP%0d spans %0d refresh intervals (supported up to 14)", a,
                        b, switch_intervals(a, b)));
      end
    end
    env.ctrl_value = CTRL_REFRESH_EN | (hash ? CTRL_HASH_EN : 0) | (drain ? CTRL_DRAIN_MODE : 0) |
        {22'h0, 2'(boot_sp), 8'h0};
    env.set_ctrl(env.ctrl_value | CTRL_INIT_EN);
    env.wait_init_done();
    env.set_ctrl(env.ctrl_value | CTRL_ADMIT_EN);
    shadow[REG_CTRL] = env.ctrl_value;
    env.reg_read(REG_STATUS, value);
    expected_sp = int'(value[1:0]);
    if (expected_sp != boot_sp) begin
      fy_tb_log::error(
          "stress", $sformatf(
          "STATUS.CUR_SP %0d after initialization with BOOT_SP %0d", expected_sp, boot_sp));
    end
    fy_tb_log::info("init", $sformatf("initialized, STATUS %08h", value));
  endtask

  // Watermarks keep WR_LOW below WR_HIGH, WR_HIGH within the queue less
  // the largest RT_RESERVE drawn, and DRAIN_MIN within WR_HIGH - WR_LOW.
  // Under stress-watermark, one draw in eight and the first of the run
  // break one of these rules or leave a drain field at 0, and must be
  // refused with the old value kept.
  task random_watermark(bit force_refuse = 0);
    logic [31:0] value;
    int unsigned room;
    int unsigned reserve;
    int unsigned high;
    int unsigned low;
    int unsigned drain_min;
    int unsigned drain_cycles;
    bit refuse;
    room = WM_RULE_ENTRIES - reserve_most();
    high = fy_urand_range(1, room);
    low = fy_urand_range(0, high - 1);
    drain_min = fy_urand_range(1, high - low);
    drain_cycles = fy_urand_range(1, 255);
    refuse = watermark_refusals && (force_refuse || $urandom % 8 == 0);
    if (refuse) begin
      reserve = shadow.exists(REG_PAGE) ? int'(shadow[REG_PAGE][13:8]) : env.rt_reserve_least;
      case ($urandom % 5)
        0: drain_min = 0;
        1: drain_cycles = 0;
        2: low = fy_urand_range(high, 63);
        3: drain_min = fy_urand_range(high - low + 1, 63);
        default: begin
          high = fy_urand_range(WM_RULE_ENTRIES - reserve + 1, 63);
          low = fy_urand_range(0, high - 1);
          drain_min = fy_urand_range(1, high - low > 63 ? 63 : high - low);
        end
      endcase
    end
    value = {8'(drain_cycles), 2'b0, 6'(drain_min), 2'b0, 6'(low), 2'b0, 6'(high)};
    if (!refuse) begin
      write_reg(REG_WATERMARK, value);
      return;
    end
    if (!shadow.exists(REG_WATERMARK)) shadow[REG_WATERMARK] = WATERMARK_RESET;
    write_reg(REG_WATERMARK, value, 1);
    env.reg_read(REG_WATERMARK, value);
    n_wm_refused++;
    if (value !== shadow[REG_WATERMARK]) begin
      fy_tb_log::error("stress", $sformatf(
                       "refused WATERMARK write changed it from %08h to %08h",
                       shadow[REG_WATERMARK], value));
    end
  endtask

  // RT_RESERVE is drawn from its least value, 0 on P4 and 16 on P3RT, to 8
  // above that on P3RT, so WR_HIGH goes up to its P3RT reset value of 24.
  function int unsigned reserve_most();
    return env.rt_reserve_least + (env.read_only[2] ? 8 : 0);
  endfunction

  // Scheduler, QoS and power registers
  task random_global_registers();
    logic [31:0] value;
    random_watermark();
    value = {
      16'(($urandom % 4 == 0) ? 0 : fy_urand_range(8, 1024)), 8'h0, 8'(fy_urand_range(0, 12))
    };
    write_reg(REG_URGENCY, value);
    value = {
      18'h0,
      6'(fy_urand_range(env.rt_reserve_least, reserve_most())),
      8'(($urandom % 3 == 0) ? 0 : fy_urand_range(1, 64))
    };
    write_reg(REG_PAGE, value);
  endtask

  task random_port_registers(int port);
    write_reg(port_reg(port, REG_QOS_RATE), 32'(($urandom % 8 == 0) ? 0 : fy_urand_range(8, 512)));
    write_reg(port_reg(port, REG_QOS_BURST), 32'(fy_urand_range(0, 128)));
    write_reg(port_reg(port, REG_QOS_WEIGHT), {18'h0, 6'(fy_urand_range(1, 63)), 8'($urandom)});
    write_reg(port_reg(port, REG_STARVE_BOUND), 32'(fy_urand_range(0, 1024)));
    write_reg(port_reg(port, REG_PORT_DEADLINE), 32'(($urandom % 2 == 0) ? 0 : fy_urand_range(1, 64
              )));
  endtask

  task configure();
    write_reg(REG_REFCFG, 32'(5'(fy_urand_range(0, 14) - 8)));
    write_reg(REG_ERR_WINDOW, 32'(fy_urand_range(2000, 70000)));
    // The run injects at most 12 errors, so no window exceeds the threshold.
    write_reg(REG_ERR_THRESH, 32'(fy_urand_range(12, 200)));
    pd_idle = ($urandom % 3 == 0) ? 0 : fy_urand_range(8, 200);
    write_reg(REG_PD_IDLE, 32'(pd_idle));
    write_reg(REG_SR_IDLE, 32'(($urandom % 2 == 0) ? 0 : fy_urand_range(300, 1500)));
    write_reg(REG_RT_PREFETCH, {16'(fy_urand_range(16, 3000)), 8'h0, 8'($urandom)});
    write_reg(REG_RT_LIMIT, 32'(($urandom % 8 == 0) ? fy_urand_range(0, 8) : fy_urand_range(9, 400
              )));
    random_watermark(1);
    random_global_registers();
    for (int port = 0; port < env.num_ports; port++) random_port_registers(port);
  endtask

  // ADDRESS POOL
  // Three rows with a few 4 KB pages each, some of them neighbours, and one
  // hot page whose blocks every port shares.
  function void draw_pages();
    logic [15:0] rows[$];
    logic [15:0] row;
    int index;
    while (rows.size() < 4) begin
      row = 16'(fy_urand_range(1, 16'hFFFF));
      if (!contains16(rows, row)) rows.push_back(row);
    end
    for (int r = 0; r < 3; r++) begin
      for (int k = 0; k < 3; k++) begin
        index = $urandom % 15;
        add_page({rows[r], 4'(index), 12'h000});
        add_page({rows[r], 4'(index + 1), 12'h000});
      end
    end
    hot_pages.push_back({rows[3], 4'($urandom), 12'h000});
    // The last block of the page is left out, so that a two-beat hot burst
    // never crosses the 4 KB boundary.
    for (int k = 0; k < 12; k++) begin
      hot_blocks.push_back(hot_pages[0] + 32'(($urandom % 127) * 32));
    end
  endfunction

  static function bit contains16(logic [15:0] values[$], logic [15:0] value);
    foreach (values[k]) if (values[k] == value) return 1;
    return 0;
  endfunction

  function void add_page(logic [AXI_ADDR_W-1:0] page);
    foreach (pages[k]) if (pages[k] == page) return;
    pages.push_back(page);
  endfunction

  // Whole pages written by the ports and recorded for the counters.
  task fill_pages(logic [AXI_ADDR_W-1:0] fill[$]);
    fy_axi_txn txn;
    int port;
    port = 0;
    foreach (fill[k]) begin
      for (int offset = 0; offset < 4096; offset += 512) begin
        txn = new();
        txn.write = 1;
        txn.id = AXI_ID_W'(port);
        txn.addr = fill[k] + 32'(offset);
        txn.len = 15;
        txn.fill_payload(0);
        send(env.writer(port), txn);
        port = (port + 1) % env.num_ports;
      end
    end
    env.wait_all_idle();
  endtask

  function void send(int port, fy_axi_txn txn);
    counter_check.bursts.push_back(txn);
    env.master[port].submit(txn);
  endfunction

  // REGIONS
  task set_region(int port, int n, bit enable, bit read_ok, bit write_ok, logic [19:0] base_page,
                  logic [19:0] limit_page);
    logic [11:0] offset;
    env.write_region(port, n, enable, read_ok, write_ok, base_page, limit_page);
    offset = port_reg(port, 12'(8 * n));
    shadow[offset+REG_REGION_BASE] = {1'b0, write_ok, read_ok, enable, 8'h0, base_page};
    shadow[offset+REG_REGION_LIMIT] = {12'h0, limit_page};
  endtask

  // A pool page that some regioned port may not read or write.
  function bit any_page_fails();
    fy_region_table_t table_value;
    for (int port = 0; port < env.num_ports; port++) begin
      table_value = env.model.region_versions[port][$];
      foreach (pages[k]) begin
        if (!fy_ref_model::region_table_pass(table_value, pages[k], 0)) return 1;
        if (!env.read_only[port] && !fy_ref_model::region_table_pass(
                table_value, pages[k], 1
            )) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // A third of the ports keep region 0 over everything. The others get
  // region 0 over a part of the pool, three to five random regions with
  // random permissions over page ranges of the pool, one disabled region,
  // region 6 over one pool page whose permissions move during the run, and
  // region 7 over the hot page.
  task program_regions();
    logic [19:0] page;
    logic [19:0] low;
    for (int port = 0; port < env.num_ports; port++) begin
      toggle_page[port]  = pages[$urandom%pages.size()][31:12];
      toggle_allow[port] = 1;
      if ($urandom % 3 == 0) continue;
      regions_used = 1;
      set_region(port, 7, 1, 1, 1, hot_pages[0][31:12], hot_pages[0][31:12]);
      set_region(port, 6, 1, 1, 1, toggle_page[port], toggle_page[port]);
      for (int n = 1; n < 6; n++) begin
        page = pages[$urandom%pages.size()][31:12];
        low  = page - 20'(fy_urand_range(0, 2));
        set_region(port, n, (n == 5) ? 0 : ($urandom % 4 != 0), $urandom % 4 != 0, 1'($urandom),
                   low, page + 20'(fy_urand_range(0, 2)));
      end
      page = pages[$urandom%pages.size()][31:12];
      set_region(port, 0, 1, 1, 1, page, page + 20'(fy_urand_range(0, 20)));
    end
    #(env.model.region_latency + 1us);
  endtask

  // BURSTS
  function logic [AXI_ID_W-1:0] random_id(int port);
    case (id_mode[port])
      0: return AXI_ID_W'($urandom % 2);
      1: return AXI_ID_W'($urandom % 8);
      default: return AXI_ID_W'($urandom);
    endcase
  endfunction

  function int pick_kind();
    int total;
    int roll;
    total = 0;
    foreach (kind_weight[k]) total += kind_weight[k];
    roll = $urandom % total;
    foreach (kind_weight[k]) begin
      if (roll < kind_weight[k]) return k;
      roll -= kind_weight[k];
    end
    return 0;
  endfunction

  function fy_axi_txn make_burst(int port);
    fy_axi_txn txn;
    int kind;
    bit write;
    int unsigned bytes;
    int unsigned beats;
    int unsigned room;
    logic [AXI_ADDR_W-1:0] page;
    write = !env.read_only[port] && ($urandom % 100 >= read_pct);
    kind  = pick_kind();
    page  = pages[$urandom%pages.size()];
    case (kind)
      1: begin
        txn = new();
        txn.write = write;
        txn.size = AXI_SIZE_W'(($urandom % 2 == 0) ? 5 : $urandom % 6);
        txn.burst = ($urandom % 3 == 0) ? BURST_FIXED : BURST_INCR;
        txn.len = AXI_LEN_W'($urandom % 2);
        txn.addr = hot_blocks[$urandom%hot_blocks.size()] + 32'($urandom % 32);
        if ($urandom % 2 == 0) txn.addr &= ~((32'd1 << txn.size) - 1);
        if (write) txn.fill_payload(1);
      end
      2: begin
        txn = new();
        txn.write = write;
        txn.size = AXI_SIZE_W'($urandom % 6);
        bytes = 1 << txn.size;
        beats = fy_urand_range(1, (4096 / bytes > 64) ? 64 : 4096 / bytes);
        if (write && txn.size < 3 && beats > 8) beats = 8;
        txn.addr = page + 32'(4096 - beats * bytes);
        if (txn.size != 0 && $urandom % 2 == 0) txn.addr += 32'($urandom % bytes);
        txn.len = AXI_LEN_W'(beats - 1);
        if (write) txn.fill_payload($urandom % 4 == 0 ? 2 : 1);
      end
      3: begin
        txn = new();
        txn.write = write;
        txn.size = AXI_SIZE_W'($urandom % 6);
        txn.burst = BURST_WRAP;
        bytes = 1 << txn.size;
        txn.len = AXI_LEN_W'((2 << ($urandom % ((write && txn.size < 2) ? 3 : 4))) - 1);
        txn.addr = page + (32'($urandom % 4096) & ~(32'(bytes) - 1));
        if (write) txn.fill_payload(1);
      end
      4: begin
        txn = new();
        txn.write = write;
        txn.size =
            AXI_SIZE_W'(($urandom % 4 == 0) ? (write ? fy_urand_range(3, 4) : $urandom % 5) : 5);
        bytes = 1 << txn.size;
        txn.addr = page + (32'($urandom % 2048) & ~(32'(bytes) - 1));
        room = (4096 - int'(txn.addr[11:0])) / bytes;
        beats = fy_urand_range(16, room > 256 ? 256 : room);
        txn.len = AXI_LEN_W'(beats - 1);
        if (write) txn.fill_payload(1);
      end
      default: begin
        txn = fy_axi_txn::random_burst(port, write, page, 4096, ($urandom % 3 == 0) ? 2 : 16,
                                       ($urandom % 8 == 0) ? 2 : 1);
      end
    endcase
    txn.id = random_id(port);
    if (env.read_only[port])
      txn.user = AXI_USER_W'(($urandom % 4 == 0) ? 0 : fy_urand_range(1, 40));
    n_kind[kind]++;
    if (txn.size != 5) n_narrow[write]++;
    if (txn.addr != (txn.addr & ~((32'd1 << txn.size) - 1))) n_unaligned++;
    if (txn.burst == BURST_FIXED) n_fixed++;
    if (txn.burst == BURST_WRAP) n_wrap++;
    if (kind == 1 && !write) hot_reads.push_back(txn);
    return txn;
  endfunction

  task port_traffic(int port);
    int unsigned submitted;
    submitted = 0;
    running_ports++;
    while (submitted < per_port) begin
      if (!hold_traffic && env.master[port].pending() < depth[port]) begin
        send(port, make_burst(port));
        submitted++;
      end else begin
        @(negedge env.axi_vif[port].aclk);
      end
    end
    running_ports--;
  endtask

  // CONTROL EVENTS
  task wait_cmd_free();
    logic [31:0] status;
    time started;
    started = $time;
    do
      env.reg_read(REG_STATUS, status);
    while ((status & (STATUS_CMD_PENDING | STATUS_SWITCH_BUSY)) != 0 && $time - started < 100us);
    if ((status & (STATUS_CMD_PENDING | STATUS_SWITCH_BUSY)) != 0) begin
      fy_tb_log::error("stress", $sformatf("CMD still pending after 100 us, STATUS %08h", status));
    end
  endtask

  // A switch to a random other set point in a random mode. On P3RT the
  // buffer level is drawn too, and a level at or above the watermark during
  // the whole switch must not end the wait on its timeout.
  task switch_event();
    int target;
    logic [31:0] value;
    bit level_met;
    do target = $urandom % NUM_SP; while (target == expected_sp);
    if (credit_case && n_switch < 2) target = (n_switch == 0) ? 2 : 1;
    drain = $urandom % 2;
    env.set_ctrl(drain ? (env.ctrl_value | CTRL_DRAIN_MODE) : (env.ctrl_value & ~CTRL_DRAIN_MODE));
    shadow[REG_CTRL] = env.ctrl_value;
    level_met = 0;
    if (env.read_only[2]) begin
      env.rt_level = 8'($urandom);
      level_met = env.rt_level >= shadow[REG_RT_PREFETCH][7:0];
      #200ns;
    end
    wait_cmd_free();
    sp_left_at[expected_sp] = $time;
    switch_to(target, 0, 150us);
    expected_sp = target;
    n_switch++;
    fy_tb_log::info("stress", $sformatf("%s switch to SP%0d done", drain ? "drain" : "hold", target
                    ));
    if (level_met) begin
      env.reg_read(REG_STATUS, value);
      n_wm_checked++;
      if ((value & STATUS_WM_TIMEOUT) != 0) begin
        fy_tb_log::error("stress", $sformatf(
                         "STATUS.WM_TIMEOUT set after a switch with rt_level %0d at or above WATERMARK %0d",
                         env.rt_level,
                         shadow[REG_RT_PREFETCH][7:0]
                         ));
      end
    end
    check_switch_done();
  endtask

  task check_switch_done();
    logic [31:0] value;
    logic [31:0] status;
    time started;
    started = $time;
    do
      env.reg_read(REG_INT_STATUS, value);
    while ((value & INT_SWITCH_DONE) == 0 && $time - started < 5us);
    if ((value & INT_SWITCH_DONE) == 0) begin
      fy_tb_log::error("stress", $sformatf(
                       "INT_STATUS.SWITCH_DONE clear 5 us after the switch, INT_STATUS %08h", value
                       ));
    end
    env.reg_read(REG_STATUS, status);
    if ((status & fy_switch_refusal::StatusRefused) != 0) begin
      fy_tb_log::error("stress", $sformatf("STATUS %08h with SWITCH_REFUSED after a legal switch",
                                           status));
    end
    clear_int(INT_SWITCH_DONE | INT_INIT_DONE);
  endtask

  // A switch past the bound. The MRW entries of the target other than its
  // set point entry take the longest delay, all before or all after the
  // clock change, whichever spans more, for this one request. The span is
  // counted with a delay of 0 as 0, so the switch is past the bound by
  // either reading of the rule. The table is written back afterwards.
  task refused_switch_event();
    int target;
    fy_mrw_words_t words;
    fy_mrw_words_t long_words[2];
    int unsigned spans[2];
    int side_used;
    bit clean;
    do target = $urandom % NUM_SP; while (target == expected_sp);
    wait_cmd_free();
    shadow_mrw(target, words);
    for (int side = 0; side < 2; side++) begin
      long_words[side] = words;
      foreach (words[k]) begin
        if (words[k][31] && words[k][7:0] == 8'(env.dev_cfg.fsp_mr_addr)) continue;
        long_words[side][k] = {1'b1, 1'(side), 6'd0, 8'd255, 8'($urandom), 8'(8'h20 + k)};
      end
      spans[side] = fy_switch_bound::span(env.dev_cfg.timing[expected_sp],
                                          env.dev_cfg.timing[target], long_words[side], 0);
    end
    side_used = spans[1] > spans[0];
    if (spans[side_used] <= fy_switch_bound::Supported) begin
      fy_tb_log::info("stress", $sformatf(
                      "no MRW table takes SP%0d to SP%0d past the bound, %0d intervals at most",
                      expected_sp, target, spans[side_used]));
      return;
    end
    foreach (words[k]) begin
      env.reg_write(REG_MRW_BASE + 12'(target * 'h40 + 4 * k), long_words[side_used][k]);
    end
    n_refused_tried++;
    refusal.request("stress", expected_sp, target, 0, 0, 0, clean);
    fy_tb_log::info("stress", $sformatf(
                    "switch SP%0d to SP%0d spanning %0d intervals %s", expected_sp, target,
                    spans[side_used], fy_switch_bound::pick(clean, "refused", "not refused cleanly")));
    foreach (words[k]) env.reg_write(REG_MRW_BASE + 12'(target * 'h40 + 4 * k), words[k]);
    clear_int(fy_switch_refusal::IntRefused);
  endtask

  task wait_devices(bit self_refresh, time limit, output bit reached);
    time started;
    started = $time;
    do begin
      reached = 1;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (env.device[ch].self_refresh != self_refresh) reached = 0;
      end
      if (!reached) #20ns;
    end while (!reached && $time - started < limit);
  endtask

  // Self-refresh entry by command under traffic, ended by port activity.
  task self_refresh_event();
    int unsigned sre_before[NUM_CHANNELS];
    bit reached;
    fy_axi_txn txn;
    int port;
    wait_devices(0, 50us, reached);
    wait_cmd_free();
    foreach (sre_before[ch]) sre_before[ch] = env.device[ch].n_sre;
    env.reg_write(REG_CMD, CMD_SR_ENTER);
    reached = 0;
    for (int k = 0; k < 2500 && !reached; k++) begin
      #20ns;
      reached = env.device[0].n_sre > sre_before[0] && env.device[1].n_sre > sre_before[1];
    end
    if (!reached) begin
      fy_tb_log::error("stress", "no SRE on both channels 50 us after the self-refresh command");
      return;
    end
    n_self_refresh++;
    #(fy_urand_range(0, 2000) * 1ns);
    port = $urandom % env.num_ports;
    txn = new();
    txn.write = 0;
    txn.id = random_id(port);
    txn.addr = hot_blocks[$urandom%hot_blocks.size()];
    txn.len = 0;
    send(port, txn);
    wait_devices(0, 50us, reached);
    if (!reached) fy_tb_log::error("stress", "still in self-refresh 50 us after a port read");
  endtask

  // Traffic paused until every port is idle, so channels may enter
  // power-down or self-refresh. Entry is counted, not required, because a
  // channel whose open banks are refreshed only once due may stay out of
  // power-down when PD_IDLE exceeds tREFIpb.
  task quiet_event();
    int unsigned low_power_before[NUM_CHANNELS];
    longint cycles;
    longint quiet_ps;
    hold_traffic = 1;
    env.wait_all_idle();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      low_power_before[ch] = env.device[ch].n_pde + env.device[ch].n_sre;
    end
    cycles   = longint'(fy_urand_range(300, 1500));
    quiet_ps = cycles * longint'(CclkPeriodNs[expected_sp] * 1000.0);
    #(quiet_ps * 1ps);
    n_quiet++;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (env.device[ch].n_pde + env.device[ch].n_sre != low_power_before[ch]) n_quiet_entered++;
    end
    hold_traffic = 0;
  endtask

  task qos_event();
    random_port_registers($urandom % env.num_ports);
    random_global_registers();
    n_qos++;
  endtask

  task toggle_event();
    int port;
    port = $urandom % env.num_ports;
    toggle_allow[port] = !toggle_allow[port];
    set_region(port, 6, 1, toggle_allow[port], toggle_allow[port], toggle_page[port],
               toggle_page[port]);
    n_toggle++;
  endtask

  // One single error at a time, so a retry never meets a second one.
  task error_event();
    int ch;
    ch = $urandom % NUM_CHANNELS;
    if (injected >= 12 || env.phy[ch].n_returned < error_due[ch] + 200) return;
    error_due[ch] = env.phy[ch].n_returned + longint'(fy_urand_range(1, 30));
    env.phy[ch].inject_error(int'(error_due[ch] - env.phy[ch].n_returned));
    injected++;
  endtask

  // New values for the timing table of a set point that has not been active
  // for 5 us, so no rule of the device model still refers to its old values.
  // A write to the active table is refused and changes nothing.
  task reprogram_event();
    int sp;
    int k;
    timing_t t;
    logic [11:0] addr;
    logic [31:0] value;
    sp = $urandom % NUM_SP;
    k = $urandom % (NumTimingFields - 1);
    addr = REG_TIMING_BASE + 12'(expected_sp * 'h80 + 4 * k);
    env.reg_write(addr, shadow[addr] ^ 32'h1, 1);
    env.reg_read(addr, value);
    if (value !== shadow[addr]) begin
      fy_tb_log::error("stress", $sformatf(
                       "refused write to the active table changed %03h from %08h to %08h",
                       addr,
                       shadow[addr],
                       value
                       ));
    end
    if (sp == expected_sp || $time - sp_left_at[sp] < 5us) return;
    t = random_timing(sp, env.dev_cfg.timing[sp].t_refipb, min_tras);
    env.dev_cfg.timing[sp] = t;
    keep_switches_supported(sp);
    t = env.dev_cfg.timing[sp];
    program_timing_table(sp);
    n_reprogram++;
    fy_tb_log::info("stress", $sformatf("SP%0d timing:%s", sp, describe_timing(t)));
  endtask

  // Every read-write register against its shadow, then status and error
  // counts against the models.
  task sweep_event();
    logic [31:0] value;
    logic [11:0] holes [$];
    foreach (shadow[addr]) begin
      env.reg_read(addr, value);
      if (value !== shadow[addr]) begin
        fy_tb_log::error("stress", $sformatf(
                         "register %03h reads %08h, last written %08h", addr, value, shadow[addr]));
      end
    end
    env.reg_read(REG_STATUS, value);
    if ((value & (STATUS_SWITCH_BUSY | STATUS_CMD_PENDING)) == 0 && int'(value[1:0]) != expected_sp) begin
      fy_tb_log::error("stress", $sformatf("STATUS %08h, expected CUR_SP %0d", value, expected_sp));
    end
    if ((value & STATUS_INIT_DONE) == 0)
      fy_tb_log::error("stress", $sformatf("STATUS %08h without INIT_DONE", value));
    env.reg_read(REG_INT_STATUS, value);
    if ((value & (INT_STEP_DOWN | INT_CMD_REFUSED | fy_switch_refusal::IntRefused)) != 0) begin
      fy_tb_log::error("stress", $sformatf(
                       "INT_STATUS %08h with STEP_DOWN, CMD_REFUSED or SWITCH_REFUSED", value));
    end
    check_error_totals(0);
    holes = '{12'h04C, 12'h0FC, 12'h114, 12'h13C, 12'h554, 12'h6C0, 12'hFFC};
    env.reg_read(holes[$urandom%holes.size()], value, 1);
    if (value !== 0) fy_tb_log::error("stress", $sformatf("unmapped address reads %08h", value));
    n_sweep++;
  endtask

  // ERR_TOTAL never falls and never passes the PHY's own count, which it
  // must equal once no read is in flight.
  task check_error_totals(bit exact);
    logic [31:0] value;
    logic [31:0] window_count;
    env.reg_read(REG_ERR_COUNT, window_count);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      env.reg_read(ch == 0 ? REG_ERR_TOTAL0 : REG_ERR_TOTAL1, value);
      if (longint'(value) < err_total_seen[ch] || longint'(value) > env.phy[ch].n_errors ||
          (exact && longint'(value) != env.phy[ch].n_errors)) begin
        fy_tb_log::error("stress", $sformatf(
                         "ERR_TOTAL%0d %0d, read before %0d, PHY flagged %0d",
                         ch,
                         value,
                         err_total_seen[ch],
                         env.phy[ch].n_errors
                         ));
      end
      if (longint'(window_count[16*ch+:16]) > env.phy[ch].n_errors) begin
        fy_tb_log::error("stress", $sformatf(
                         "ERR_COUNT channel %0d %0d above the %0d errors flagged",
                         ch,
                         window_count[16*ch+:16],
                         env.phy[ch].n_errors
                         ));
      end
      err_total_seen[ch] = longint'(value);
    end
  endtask

  typedef enum int {
    EV_SWITCH,
    EV_SELF_REFRESH,
    EV_QUIET,
    EV_QOS,
    EV_REGION,
    EV_SNAPSHOT,
    EV_SWEEP,
    EV_ERROR,
    EV_TABLE,
    EV_REFUSED
  } event_e;

  task control();
    event_e choice;
    event_e weighted[$];
    weighted = '{
        EV_SWITCH,
        EV_SWITCH,
        EV_SWITCH,
        EV_SWITCH,
        EV_SELF_REFRESH,
        EV_SELF_REFRESH,
        EV_QUIET,
        EV_QUIET,
        EV_QOS,
        EV_QOS,
        EV_REGION,
        EV_REGION,
        EV_SNAPSHOT,
        EV_SNAPSHOT,
        EV_SWEEP,
        EV_SWEEP,
        EV_ERROR,
        EV_ERROR,
        EV_ERROR,
        EV_TABLE,
        EV_REFUSED
    };
    control_running = 1;
    while (!traffic_done) begin
      #(fy_urand_range(300, 2500) * 1ns);
      if (traffic_done) break;
      // The first event is a switch, so every run has one. The credit case
      // starts with its two recorded switches. A refused switch follows, so
      // every run has one of those too.
      if (n_switch == 0 || (credit_case && n_switch < 2)) choice = EV_SWITCH;
      else if (!refused_forced) choice = EV_REFUSED;
      else choice = weighted[$urandom%weighted.size()];
      if (choice == EV_REFUSED) refused_forced = 1;
      fy_tb_log::info("stress", choice.name());
      case (choice)
        EV_SWITCH: switch_event();
        EV_SELF_REFRESH: self_refresh_event();
        EV_QUIET: quiet_event();
        EV_QOS: qos_event();
        EV_REGION: toggle_event();
        EV_SNAPSHOT: begin
          counter_check.snapshot(0);
          n_snapshot++;
        end
        EV_SWEEP: sweep_event();
        EV_ERROR: error_event();
        EV_REFUSED: refused_switch_event();
        default: reprogram_event();
      endcase
    end
    control_running = 0;
  endtask

  // +cmd_trace prints every command the device models take, from controller
  // cycle +trace_from on.
  task command_trace();
    longint from_cycle;
    if (!$value$plusargs("trace_from=%d", from_cycle)) from_cycle = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      automatic int c = ch;
      fork
        forever begin
          @(env.device[c].edge_done);
          if (env.device[c].cycle >= from_cycle) trace_edge(c);
        end
      join_none
    end
  endtask

  function void trace_edge(int ch);
    fy_device dev;
    longint c;
    string text;
    dev = env.device[ch];
    c = dev.cycle;
    text = "";
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (dev.act_at[b] == c) text = {text, $sformatf(" ACT b%0d row %0h", b, dev.open_row[b])};
      if (dev.pre_at[b] == c) text = {text, $sformatf(" PRE b%0d", b)};
      if (dev.rd_at[b] == c) text = {text, $sformatf(" RD b%0d", b)};
      if (dev.wr_at[b] == c) text = {text, $sformatf(" WR b%0d", b)};
      if (dev.refpb_at[b] == c) text = {text, $sformatf(" REFpb b%0d", b)};
    end
    if (dev.last_preab == c) text = {text, " PREAB"};
    if (dev.last_refab == c) text = {text, " REFab"};
    if (dev.last_mrw == c) text = {text, " MRW"};
    if (dev.last_pde == c) text = {text, " PDE"};
    if (dev.last_pdx == c) text = {text, " PDX"};
    if (dev.last_sre == c) text = {text, " SRE"};
    if (dev.last_srx == c) text = {text, " SRX"};
    if (text != "") $display("%0t ch%0d cycle %0d:%s", $time, ch, c, text);
  endfunction

  // RUN
  virtual task body();

    // Draw the run
    randomize_timing();
    env.dev_cfg.rd_latency = fy_urand_range(2, 24);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) env.phy[ch].ack_delay_cycles = fy_urand_range(1, 12);
    boot_sp = $urandom % NUM_SP;
    void'($value$plusargs("boot_sp=%d", boot_sp));
    if (credit_case) begin
      set_credit_tables();
      boot_sp = 1;
    end
    hash = $urandom % 2;
    drain = $urandom % 2;
    read_pct = fy_urand_range(30, 80);
    kind_weight = '{
        fy_urand_range(4, 10),
        fy_urand_range(1, 4),
        fy_urand_range(0, 2),
        fy_urand_range(0, 2),
        fy_urand_range(0, 1)
    };
    for (int port = 0; port < env.num_ports; port++) begin
      id_mode[port] = $urandom % 3;
      depth[port] = fy_urand_range(4, 48);
      env.master[port].aw_gap_pct = fy_urand_range(0, 60);
      env.master[port].w_gap_pct = fy_urand_range(0, 60);
      env.master[port].ar_gap_pct = fy_urand_range(0, 60);
      env.master[port].b_ready_pct = fy_urand_range(20, 100);
      env.master[port].r_ready_pct = fy_urand_range(20, 100);
    end
    env.master[env.num_ports-1].max_reads  = MAX_READS + 8;
    env.master[env.num_ports-1].max_writes = MAX_WRITES + 4;
    draw_pages();
    fy_tb_log::info("stress", $sformatf(
                    "boot SP%0d, hash %0b, %s mode, read latency %0d, reads %0d%%, kinds %0d %0d %0d %0d %0d",
                    boot_sp,
                    hash,
                    drain ? "drain" : "hold",
                    env.dev_cfg.rd_latency,
                    read_pct,
                    kind_weight[0],
                    kind_weight[1],
                    kind_weight[2],
                    kind_weight[3],
                    kind_weight[4]
                    ));
    for (int sp = 0; sp < NUM_SP; sp++) begin
      fy_tb_log::info("stress", $sformatf(
                      "SP%0d timing:%s", sp, describe_timing(env.dev_cfg.timing[sp])));
    end

    counter_check = new(env);
    if ($test$plusargs("cmd_trace")) command_trace();
    stress_bringup();
    start_monitor();
    start_power_watch();
    refusal = new(env);
    refusal.start();
    counter_check.measure_periods();
    configure();
    foreach (err_total_seen[ch]) begin
      err_total_seen[ch] = 0;
      error_due[ch] = 0;
    end

    fill_pages(pages);
    fill_pages(hot_pages);
    program_regions();

    // Traffic and control
    running_ports   = 0;
    control_running = 0;
    for (int port = 0; port < env.num_ports; port++) begin
      automatic int p = port;
      fork
        port_traffic(p);
      join_none
    end
    if (events_on) begin
      fork
        control();
      join_none
    end
    #1ns;
    wait (running_ports == 0);
    traffic_done = 1;
    wait (!control_running);
    env.wait_all_idle();
    #2us;

    // Idle totals and counters are exact
    sweep_event();
    check_error_totals(1);
    counter_check.snapshot(0);
    n_snapshot++;
    report();
  endtask

  function void report();
    int unsigned hot_beats;
    hot_beats = 0;
    foreach (hot_reads[k]) hot_beats += hot_reads[k].rdata.size();
    figure("stress", $sformatf(
           "bursts pool %0d, hot %0d, ending at 4 KB %0d, wrap %0d, long %0d; narrow reads %0d, narrow writes %0d, unaligned %0d, FIXED %0d, WRAP %0d; hot read beats %0d",
           n_kind[0],
           n_kind[1],
           n_kind[2],
           n_kind[3],
           n_kind[4],
           n_narrow[0],
           n_narrow[1],
           n_unaligned,
           n_fixed,
           n_wrap,
           hot_beats
           ));
    figure("stress", $sformatf(
           "events: switches %0d, refused switches %0d of %0d, self-refresh %0d, quiet %0d (channel entries %0d), QoS %0d, region moves %0d, snapshots %0d, sweeps %0d, table rewrites %0d, errors injected %0d, WM_TIMEOUT checks %0d, refused WATERMARK writes %0d",
           n_switch,
           refusal.n_refused,
           n_refused_tried,
           n_self_refresh,
           n_quiet,
           n_quiet_entered,
           n_qos,
           n_toggle,
           n_snapshot,
           n_sweep,
           n_reprogram,
           injected,
           n_wm_checked,
           n_wm_refused
           ));
    figure("stress", $sformatf(
           "reference model: %0d beats met two unordered writes, %0d of %0d explained beats needed two or more writes; SLVERR R %0d B %0d",
           env.model.order_free,
           env.model.order_mixed,
           env.model.order_checks,
           env.sb.n_r_slverr,
           env.sb.n_b_slverr
           ));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (env.device[ch].n_ref == 0)
        fy_tb_log::error("stress", $sformatf("no refresh on channel %0d", ch));
    end
    if (hot_beats == 0) fy_tb_log::error("stress", "no read of a hot block");
    if (n_narrow[0] == 0 || (n_narrow[1] == 0 && read_pct < 100)) begin
      fy_tb_log::error("stress", "no narrow read or write burst");
    end
    if (events_on && n_switch + n_self_refresh + n_quiet == 0) begin
      fy_tb_log::error("stress", "no switch, self-refresh or quiet period in the run");
    end
    if (regions_used && any_page_fails() && env.sb.n_r_slverr + env.sb.n_b_slverr == 0) begin
      fy_tb_log::error("stress", "a pool page fails its region but no SLVERR was seen");
    end
  endfunction
endclass

// STRESS TEST SELECTION
// stress-refresh-credit is the same test under its own name, for a seed that
// fails as a known issue while the other seeds of stress still gate the run.
// stress-watermark adds the refused WATERMARK writes under its own name for
// the same reason.
function automatic fy_test fy_make_stress_test(string name, fy_tb_env env);
  fy_test_stress stress;
  if (!(name inside {"stress", "stress-refresh-credit", "stress-watermark"})) return null;
  stress = new(env);
  stress.credit_case = (name == "stress-refresh-credit");
  stress.watermark_refusals = (name == "stress-watermark");
  return stress;
endfunction
