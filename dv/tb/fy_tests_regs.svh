// REGISTER MAP
// The expected values come from the register tables of the interface
// specification. They are kept as a shadow of the whole map, which is read
// back in full after each group of writes to catch a write that lands in the
// wrong register.
class fy_test_reg_map extends fy_test;
  localparam logic [11:0] REG_CMD_WORD = 12'h008;
  localparam logic [11:0] REG_INT_STATUS = 12'h00C;
  localparam logic [11:0] REG_INT_ENABLE = 12'h010;
  localparam logic [11:0] REG_REFCFG_WORD = 12'h020;
  localparam logic [11:0] REG_ERRCFG_WINDOW = 12'h024;
  localparam logic [11:0] REG_ERRCFG_THRESH = 12'h028;
  localparam logic [11:0] REG_PD_IDLE = 12'h02C;
  localparam logic [11:0] REG_SR_IDLE = 12'h030;
  localparam logic [11:0] REG_RT_PREFETCH = 12'h034;
  localparam logic [11:0] REG_ERR_COUNT = 12'h038;
  localparam logic [11:0] REG_RT_LIMIT = 12'h03C;
  localparam logic [11:0] REG_COUNTER_CTRL = 12'h040;
  localparam logic [11:0] REG_ERR_TOTAL0 = 12'h044;
  localparam logic [11:0] REG_ERR_TOTAL1 = 12'h048;
  localparam int TimingRegs = 21;
  localparam int XsrIndex = 18;
  localparam int RefiIndex = 20;
  localparam int RpIndex = 1;
  localparam int EntryWaits = 7;
  localparam int EntryWait[EntryWaits] = '{2, 3, 4, 11, 12, 13, 16};  // tRAS to tXP
  localparam int MrwEntries = 8;

  localparam logic [31:0] StatusInitDone = 32'h0000_0004;
  localparam logic [31:0] StatusSwitchBusy = 32'h0000_0008;
  localparam logic [31:0] StatusCmdPending = 32'h0000_0200;
  localparam logic [31:0] IntInitDone = 32'h0000_0004;
  localparam logic [31:0] IntCmdRefused = 32'h0000_0008;
  localparam logic [31:0] CounterBusy = 32'h8000_0000;

  // Reset values of the timing tables, SP0 to SP2, in register order
  localparam int TimingReset[NUM_SP][TimingRegs] = '{
      '{6, 6, 14, 3, 14, 2, 7, 1, 2, 8, 4, 29, 68, 29, 4, 5, 3, 3, 70, 5, 78},
      '{3, 3, 7, 2, 7, 1, 4, 1, 1, 4, 3, 15, 34, 15, 2, 3, 2, 2, 35, 3, 39},
      '{2, 2, 4, 1, 4, 1, 2, 1, 1, 2, 2, 8, 17, 8, 1, 2, 1, 1, 18, 2, 19}
  };

  bit pending_case;  // runs only the CMD writes that meet a pending command

  // SHADOW OF THE MAP
  logic [31:0] expected[logic [11:0]];
  logic [31:0] known[logic [11:0]];  // bits whose value the specification fixes now
  logic [31:0] reset_value[logic [11:0]];
  string reg_name[logic [11:0]];
  logic [11:0] reg_order[$];

  int unsigned reads_checked;
  int unsigned writes_checked;
  int unsigned refusals_checked;

  function new(fy_tb_env env, bit pending_case = 0);
    super.new(env);
    this.pending_case = pending_case;
    min_checked = 0;  // no AXI traffic
    reads_checked = 0;
    writes_checked = 0;
    refusals_checked = 0;
  endfunction

  function void add(logic [11:0] addr, string name, logic [31:0] value, logic [31:0] fixed = '1);
    reg_order.push_back(addr);
    reg_name[addr] = name;
    expected[addr] = value;
    reset_value[addr] = value;
    known[addr] = fixed;
  endfunction

  function logic [11:0] port_addr(int port, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * 12'(port) + 12'(offset);
  endfunction

  function logic [11:0] timing_addr(int sp, int index);
    return REG_TIMING_BASE + 12'(sp * 'h80 + 4 * index);
  endfunction

  function logic [11:0] mrw_addr(int sp, int entry);
    return REG_MRW_BASE + 12'(sp * 'h40 + 4 * entry);
  endfunction

  function void build_map();
    string timing_names[TimingRegs] = '{
        "tRCD",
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
        "tRFCab",
        "tpbR2pbR",
        "tMRW",
        "tMRD",
        "tXP",
        "tCKE",
        "tXSR",
        "tSR",
        "tREFIpb"
    };

    // Global registers. CUR_SP has no value before initialization.
    add(REG_CTRL, "CTRL", 32'h0000_0010);
    add(REG_STATUS, "STATUS", 32'h0000_0000, 32'hFFFF_FFFC);
    add(REG_CMD_WORD, "CMD", 32'h0000_0000);
    add(REG_INT_STATUS, "INT_STATUS", 32'h0000_0000);
    add(REG_INT_ENABLE, "INT_ENABLE", 32'h0000_0000);
    add(REG_WATERMARK, "WATERMARK", WATERMARK_RESET);
    add(REG_URGENCY, "URGENCY", 32'h0400_0004);
    add(REG_PAGE, "PAGE", {18'h0, 6'(RT_RESERVE_RESET), 8'h0});
    add(REG_REFCFG_WORD, "REFCFG", 32'h0000_0000);
    add(REG_ERRCFG_WINDOW, "ERRCFG_WINDOW", 32'h0001_0000);
    add(REG_ERRCFG_THRESH, "ERRCFG_THRESH", 32'h0000_0010);
    add(REG_PD_IDLE, "PD_IDLE", 32'h0000_0000);
    add(REG_SR_IDLE, "SR_IDLE", 32'h0000_0000);
    add(REG_RT_PREFETCH, "RT_PREFETCH", 32'h1000_0000);
    add(REG_ERR_COUNT, "ERR_COUNT", 32'h0000_0000);
    add(REG_RT_LIMIT, "RT_LIMIT", 32'h0000_00A0);
    add(REG_COUNTER_CTRL, "COUNTER_CTRL", 32'h0000_0000);
    add(REG_ERR_TOTAL0, "ERR_TOTAL0", 32'h0000_0000);
    add(REG_ERR_TOTAL1, "ERR_TOTAL1", 32'h0000_0000);

    // Per-port registers. The counter registers hold the last snapshot, so
    // they have a value only once one has been taken.
    for (int port = 0; port < MAX_PORTS; port++) begin
      bit present;
      present = port < env.num_ports;
      add(port_addr(port, 'h00), $sformatf("QOS_RATE %0d", port), present ? 32'h0000_0100 : 0);
      add(port_addr(port, 'h04), $sformatf("QOS_BURST %0d", port), present ? 32'd64 : 0);
      add(port_addr(port, 'h08), $sformatf("QOS_WEIGHT %0d", port), present ? 32'h0000_1001 : 0);
      add(port_addr(port, 'h0C), $sformatf("STARVE_BOUND %0d", port), present ? 32'd256 : 0);
      add(port_addr(port, 'h10), $sformatf("PORT_DEADLINE %0d", port), 0);
      add(port_addr(port, 'h20), $sformatf("RD_BYTES_LO %0d", port), 0, present ? 0 : '1);
      add(port_addr(port, 'h24), $sformatf("RD_BYTES_HI %0d", port), 0, present ? 0 : '1);
      add(port_addr(port, 'h28), $sformatf("WR_BYTES_LO %0d", port), 0, present ? 0 : '1);
      add(port_addr(port, 'h2C), $sformatf("WR_BYTES_HI %0d", port), 0, present ? 0 : '1);
      add(port_addr(port, 'h30), $sformatf("LAT_SUM %0d", port), 0, present ? 0 : '1);
      add(port_addr(port, 'h34), $sformatf("LAT_MAX %0d", port), 0, present ? 0 : '1);
      add(port_addr(port, 'h38), $sformatf("LAT_COUNT %0d", port), 0, present ? 0 : '1);
      for (int n = 0; n < NUM_REGIONS; n++) begin
        add(port_addr(port, 'h40 + 8 * n), $sformatf("REGION_BASE %0d.%0d", port, n),
            (present && n == 0) ? 32'h7000_0000 : 0);
        add(port_addr(port, 'h44 + 8 * n), $sformatf("REGION_LIMIT %0d.%0d", port, n),
            (present && n == 0) ? 32'h000F_FFFF : 0);
      end
    end

    // Timing and MRW tables
    for (int sp = 0; sp < NUM_SP; sp++) begin
      for (int k = 0; k < TimingRegs; k++) begin
        add(timing_addr(sp, k), $sformatf("SP%0d %s", sp, timing_names[k]), TimingReset[sp][k]);
      end
      for (int entry = 0; entry < MrwEntries; entry++) begin
        add(mrw_addr(sp, entry), $sformatf("SP%0d MRW %0d", sp, entry), 0);
      end
    end
  endfunction

  // CHECKS
  function string describe(logic [11:0] addr);
    return reg_name.exists(addr) ? $sformatf("%s (%03h)", reg_name[addr], addr) :
        $sformatf("%03h", addr);
  endfunction

  task check(logic [11:0] addr, string when);
    logic [31:0] value;
    env.reg_read(addr, value);
    reads_checked++;
    if (((value ^ expected[addr]) & known[addr]) !== 0) begin
      string name;
      name = describe(addr);
      fy_tb_log::error("reg-map", $sformatf(
                       "%s: %s reads %08h, expected %08h in bits %08h",
                       when,
                       name,
                       value,
                       expected[addr],
                       known[addr]
                       ));
    end
  endtask

  task check_all(string when);
    foreach (reg_order[k]) check(reg_order[k], when);
  endtask

  // A write the specification accepts. The register then reads readback.
  task accept(logic [11:0] addr, logic [31:0] data, logic [31:0] readback, logic [3:0] strb = 4'hF);
    bit slverr;
    env.apb.write(addr, data, slverr, strb);
    writes_checked++;
    if (slverr) begin
      fy_tb_log::error("reg-map", $sformatf(
                       "write of %08h (strobes %04b) to %s: PSLVERR", data, strb, describe(addr)));
    end
    expected[addr] = readback;
    check(addr, $sformatf("after writing %08h", data));
  endtask

  // A write the specification refuses: PSLVERR, and the old value stays.
  task refuse(logic [11:0] addr, logic [31:0] data, string rule, logic [3:0] strb = 4'hF);
    bit slverr;
    env.apb.write(addr, data, slverr, strb);
    refusals_checked++;
    if (!slverr) begin
      string name;
      name = describe(addr);
      fy_tb_log::error(
          "reg-map", $sformatf(
          "write of %08h (strobes %04b) to %s: no PSLVERR, refused by %s", data, strb, name, rule));
    end
    check(addr, $sformatf("after the refused write of %08h (%s)", data, rule));
  endtask

  // All ones, all zeros, then the reset value.
  task ones_and_zeros(logic [11:0] addr, logic [31:0] fields);
    accept(addr, '1, fields);
    accept(addr, '0, '0);
    accept(addr, reset_value[addr], reset_value[addr]);
  endtask

  // Writes to a read-only register are ignored without PSLVERR.
  task read_only(logic [11:0] addr);
    accept(addr, '1, expected[addr]);
    accept(addr, '0, expected[addr]);
  endtask

  task wait_pclk(int cycles);
    repeat (cycles) @(negedge env.apb_vif.pclk);
  endtask

  task check_irq(logic level, string when);
    wait_pclk(2);
    if (env.apb_vif.irq !== level) begin
      fy_tb_log::error("reg-map", $sformatf(
                       "%s: irq_o is %b, expected %b", when, env.apb_vif.irq, level));
    end
  endtask

  task poll(logic [11:0] addr, logic [31:0] mask, logic [31:0] value, time limit,
            output logic [31:0] last);
    time started;
    started = $time;
    do begin
      env.reg_read(addr, last);
      if ((last & mask) == value) return;
      #200ns;
    end while ($time - started < limit);
  endtask

  // RESET
  task release_resets();
    env.rst_vif.cresetn = 1'b0;
    env.apb_vif.presetn = 1'b0;
    for (int port = 0; port < env.num_ports; port++) env.axi_vif[port].aresetn = 1'b0;
    #200ns;
    env.apb_vif.presetn = 1'b1;
    for (int port = 0; port < env.num_ports; port++) env.axi_vif[port].aresetn = 1'b1;
    env.rst_vif.cresetn = 1'b1;
    #1us;
  endtask

  // GLOBAL REGISTERS
  task global_fields();
    // INIT_EN stays clear. BOOT_SP 3 names no set point and is refused, so
    // each BOOT_SP bit is set beside every other field in turn.
    refuse(REG_CTRL, 32'hFFFF_FFDF, "BOOT_SP 3");
    accept(REG_CTRL, 32'hFFFF_FEDF, 32'h0000_021F);
    refuse(REG_CTRL, 32'h0000_0300, "BOOT_SP 3 in byte 1", 4'h2);
    accept(REG_CTRL, 32'hFFFF_FDDF, 32'h0000_011F);
    refuse(REG_CTRL, 32'h0000_FF00, "byte 1 all ones", 4'h2);
    accept(REG_CTRL, '0, '0);
    accept(REG_CTRL, reset_value[REG_CTRL], reset_value[REG_CTRL]);

    read_only(REG_STATUS);
    read_only(REG_ERR_COUNT);
    read_only(REG_ERR_TOTAL0);
    read_only(REG_ERR_TOTAL1);

    // Nothing is pending yet, so a clear of every bit changes nothing.
    accept(REG_INT_STATUS, '1, '0);
    accept(REG_INT_STATUS, '0, '0);

    ones_and_zeros(REG_INT_ENABLE, 32'h0000_001F);
    check_irq(1'b0, "no interrupt pending");
    ones_and_zeros(REG_URGENCY, 32'hFFFF_00FF);
    ones_and_zeros(REG_ERRCFG_WINDOW, 32'h00FF_FFFF);
    ones_and_zeros(REG_ERRCFG_THRESH, 32'h0000_FFFF);
    ones_and_zeros(REG_PD_IDLE, 32'h0000_FFFF);
    ones_and_zeros(REG_SR_IDLE, 32'h00FF_FFFF);
    ones_and_zeros(REG_RT_PREFETCH, 32'hFFFF_00FF);
    ones_and_zeros(REG_RT_LIMIT, 32'h0000_01FF);

    // SETTLE of -1 is in range.
    ones_and_zeros(REG_REFCFG_WORD, 32'h0000_001F);
  endtask

  task settle_rule();
    accept(REG_REFCFG_WORD, 32'd6, 32'd6);
    refuse(REG_REFCFG_WORD, 32'd7, "SETTLE +7");
    refuse(REG_REFCFG_WORD, 32'h10, "SETTLE -16");
    refuse(REG_REFCFG_WORD, 32'd23, "SETTLE -9");
    accept(REG_REFCFG_WORD, 32'd24, 32'd24);
    refuse(REG_REFCFG_WORD, 32'hFFFF_FFE7, "SETTLE +7 with the upper bits set");
    accept(REG_REFCFG_WORD, 32'd0, 32'd0);
  endtask

  // WATERMARK AND PAGE
  // Fields as {DRAIN_CYCLES, DRAIN_MIN, WR_LOW, WR_HIGH}, one byte each.
  task watermark_rule();
    if (TB_P3RT) watermark_rule_p3rt();
    else watermark_rule_p4();
  endtask

  task watermark_rule_p4();
    refuse(REG_WATERMARK, '1, "WR_LOW not below WR_HIGH");
    refuse(REG_WATERMARK, '0, "WR_HIGH, DRAIN_MIN and DRAIN_CYCLES of 0");

    // Accepted settings that between them set every field bit. The bits that
    // no field holds are written as ones in the first.
    accept(REG_WATERMARK, 32'hFFC1_EFF0, 32'hFF01_2F30);
    accept(REG_WATERMARK, 32'h0130_0030, 32'h0130_0030);
    accept(REG_WATERMARK, 32'h801F_102F, 32'h801F_102F);
    accept(REG_WATERMARK, 32'h7E2F_0130, 32'h7E2F_0130);

    // Each inequality one step past its bound
    refuse(REG_WATERMARK, 32'h0130_0130, "DRAIN_MIN above WR_HIGH - WR_LOW");
    refuse(REG_WATERMARK, 32'h0101_1414, "WR_LOW equal to WR_HIGH");
    refuse(REG_WATERMARK, 32'h0101_0031, "WR_HIGH above 48");
    refuse(REG_WATERMARK, 32'h0000_0130, "DRAIN_MIN and DRAIN_CYCLES of 0");
    refuse(REG_WATERMARK, 32'h0100_0130, "DRAIN_MIN of 0");
    refuse(REG_WATERMARK, 32'h002F_0130, "DRAIN_CYCLES of 0");

    // The rule takes the fields after the byte strobes.
    refuse(REG_WATERMARK, 32'h00FF_FFFF, "DRAIN_CYCLES of 0 through one strobe", 4'b1000);
    refuse(REG_WATERMARK, 32'hFFFF_FF3F, "WR_HIGH of 63 through one strobe", 4'b0001);
    accept(REG_WATERMARK, 32'hFF01_FFFF, 32'h7E01_0130, 4'b0100);

    // PAGE: IDLE_CLOSE has no rule, RT_RESERVE counts against WR_HIGH.
    refuse(REG_PAGE, '1, "RT_RESERVE of 63 with WR_HIGH 48");
    accept(REG_PAGE, 32'h0000_00FF, 32'h0000_00FF);
    accept(REG_PAGE, '0, '0);
    refuse(REG_PAGE, 32'h0000_0100, "RT_RESERVE of 1 with WR_HIGH 48");
    accept(REG_WATERMARK, 32'h0101_0001, 32'h0101_0001);
    accept(REG_PAGE, 32'h0000_2F00, 32'h0000_2F00);
    refuse(REG_PAGE, 32'h0000_3000, "RT_RESERVE of 48 with WR_HIGH 1");
    accept(REG_PAGE, 32'hFFFF_D0FF, 32'h0000_10FF);
    accept(REG_PAGE, 32'h0000_2F00, 32'h0000_2F00);
    refuse(REG_WATERMARK, 32'h0101_0002, "WR_HIGH of 2 with RT_RESERVE 47");
    accept(REG_PAGE, '0, '0);
    accept(REG_WATERMARK, reset_value[REG_WATERMARK], reset_value[REG_WATERMARK]);
  endtask

  // P3RT starts from RT_RESERVE 16, its least value, so WR_HIGH is at most
  // 32 and WR_LOW at most 31. Bit 5 of WR_LOW cannot be set by an accepted
  // write and is left out of the field sweep.
  task watermark_rule_p3rt();
    refuse(REG_WATERMARK, '1, "WR_LOW not below WR_HIGH");
    refuse(REG_WATERMARK, '0, "WR_HIGH, DRAIN_MIN and DRAIN_CYCLES of 0");

    // Accepted settings that between them set every other field bit. The
    // bits that no field holds are written as ones in the first.
    accept(REG_WATERMARK, 32'hFFC1_DFE0, 32'hFF01_1F20);
    accept(REG_WATERMARK, 32'h0120_0020, 32'h0120_0020);
    accept(REG_WATERMARK, 32'h801E_011F, 32'h801E_011F);
    accept(REG_WATERMARK, 32'h7E10_0F1F, 32'h7E10_0F1F);

    // Each inequality one step past its bound
    refuse(REG_WATERMARK, 32'h0121_0020, "DRAIN_MIN above WR_HIGH - WR_LOW");
    refuse(REG_WATERMARK, 32'h0101_1414, "WR_LOW equal to WR_HIGH");
    refuse(REG_WATERMARK, 32'h0101_0021, "WR_HIGH 33 above 48 - RT_RESERVE 16");
    refuse(REG_WATERMARK, 32'h0000_0120, "DRAIN_MIN and DRAIN_CYCLES of 0");
    refuse(REG_WATERMARK, 32'h0100_0120, "DRAIN_MIN of 0");
    refuse(REG_WATERMARK, 32'h001F_0120, "DRAIN_CYCLES of 0");

    // The rule takes the fields after the byte strobes.
    refuse(REG_WATERMARK, 32'h00FF_FFFF, "DRAIN_CYCLES of 0 through one strobe", 4'b1000);
    refuse(REG_WATERMARK, 32'hFFFF_FF3F, "WR_HIGH of 63 through one strobe", 4'b0001);
    refuse(REG_WATERMARK, 32'hFFFF_FF21, "WR_HIGH of 33 through one strobe", 4'b0001);
    accept(REG_WATERMARK, 32'hFF01_FFFF, 32'h7E01_0F1F, 4'b0100);

    // PAGE from WR_HIGH 31: IDLE_CLOSE has no rule, RT_RESERVE has the floor
    // of 16 and counts against WR_HIGH.
    refuse(REG_PAGE, '1, "RT_RESERVE of 63 with WR_HIGH 31");
    accept(REG_PAGE, 32'h0000_10FF, 32'h0000_10FF);
    refuse(REG_PAGE, '0, "RT_RESERVE of 0 below the floor of 16");
    refuse(REG_PAGE, 32'h0000_0F00, "RT_RESERVE of 15 below the floor of 16");
    refuse(REG_PAGE, 32'h0000_0000, "RT_RESERVE of 0 through one strobe", 4'b0010);
    refuse(REG_PAGE, 32'h0000_0F00, "RT_RESERVE of 15 through one strobe", 4'b0010);
    accept(REG_PAGE, 32'h0000_1000, 32'h0000_1000);
    accept(REG_PAGE, 32'h0000_1100, 32'h0000_1100);
    refuse(REG_WATERMARK, 32'h0000_0020, "WR_HIGH of 32 with RT_RESERVE 17", 4'b0001);
    accept(REG_PAGE, 32'h0000_1000, 32'h0000_1000);
    accept(REG_WATERMARK, 32'h0000_0020, 32'h7E01_0F20, 4'b0001);
    refuse(REG_PAGE, 32'h0000_1100, "RT_RESERVE of 17 with WR_HIGH 32");
    refuse(REG_PAGE, 32'h0000_1100, "RT_RESERVE of 17 with WR_HIGH 32 through one strobe",
           4'b0010);
    refuse(REG_PAGE, 32'h0000_0F00, "RT_RESERVE of 15 with WR_HIGH 32");
    accept(REG_PAGE, 32'hFFFF_D0FF, 32'h0000_10FF);
    accept(REG_WATERMARK, 32'h0101_0001, 32'h0101_0001);
    accept(REG_PAGE, 32'h0000_2F00, 32'h0000_2F00);
    refuse(REG_PAGE, 32'h0000_3000, "RT_RESERVE of 48 with WR_HIGH 1");
    refuse(REG_WATERMARK, 32'h0101_0002, "WR_HIGH of 2 with RT_RESERVE 47");
    refuse(REG_PAGE, 32'h0000_0F00, "RT_RESERVE of 15 with WR_HIGH 1");
    accept(REG_PAGE, reset_value[REG_PAGE], reset_value[REG_PAGE]);
    accept(REG_WATERMARK, reset_value[REG_WATERMARK], reset_value[REG_WATERMARK]);
  endtask

  // PER-PORT REGISTERS
  task port_fields(int port);
    if (port >= env.num_ports) begin
      // A port the variant does not have reads zero and ignores writes.
      foreach (reg_order[k]) begin
        logic [11:0] addr;
        addr = reg_order[k];
        if (addr >= port_addr(port, 0) && addr < port_addr(port, 'h80)) accept(addr, '1, '0);
      end
      return;
    end
    ones_and_zeros(port_addr(port, 'h00), 32'h0000_FFFF);
    ones_and_zeros(port_addr(port, 'h04), 32'h0000_FFFF);
    ones_and_zeros(port_addr(port, 'h08), 32'h0000_3FFF);
    ones_and_zeros(port_addr(port, 'h0C), 32'h0000_FFFF);
    ones_and_zeros(port_addr(port, 'h10), 32'h0000_00FF);
    for (int offset = 'h20; offset <= 'h38; offset += 4) read_only(port_addr(port, offset));
    for (int n = 0; n < NUM_REGIONS; n++) begin
      ones_and_zeros(port_addr(port, 'h40 + 8 * n), 32'h700F_FFFF);
      ones_and_zeros(port_addr(port, 'h44 + 8 * n), 32'h000F_FFFF);
    end
  endtask

  // TIMING AND MRW TABLES
  task timing_fields(int sp);
    logic [11:0] xsr;
    logic [11:0] refi;
    logic [11:0] rp;
    xsr  = timing_addr(sp, XsrIndex);
    refi = timing_addr(sp, RefiIndex);
    rp   = timing_addr(sp, RpIndex);

    // With tREFIpb at its largest every wait fits both interval rules
    accept(refi, '1, 32'h0000_0FFF);
    for (int k = 0; k < TimingRegs; k++) begin
      if (k == XsrIndex || k == RefiIndex) continue;
      ones_and_zeros(timing_addr(sp, k), 32'h0000_00FF);
    end
    accept(xsr, '1, 32'h0000_00FF);
    accept(xsr, '0, '0);

    // tRP and the self-refresh entry waits at 1
    accept(rp, 32'd1, 32'd1);
    foreach (EntryWait[k]) accept(timing_addr(sp, EntryWait[k]), 32'd1, 32'd1);

    // tXSR + 3 against 7 times tREFIpb, with a tXSR of 0 taken as 1
    refuse(refi, '0, "a tREFIpb of 0");
    accept(refi, 32'd1, 32'd1);
    accept(xsr, 32'd4, 32'd4);
    refuse(xsr, 32'd5, "tXSR 5 with tREFIpb 1");
    accept(refi, 32'd2, 32'd2);
    accept(xsr, 32'd11, 32'd11);
    refuse(xsr, 32'd12, "tXSR 12 with tREFIpb 2");
    refuse(refi, 32'd1, "tREFIpb 1 with tXSR 11");
    refuse(refi, '0, "a tREFIpb of 0");
    accept(xsr, '0, '0);

    // W + tRP + 3 against 7 times tREFIpb, each wait of W at the edge
    foreach (EntryWait[k]) begin
      accept(timing_addr(sp, EntryWait[k]), 32'd10, 32'd10);
      refuse(timing_addr(sp, EntryWait[k]), 32'd11, "the self-refresh entry rule, W 11 at tREFIpb 2");
      refuse(rp, 32'd2, "the self-refresh entry rule, tRP 2 with W 10 at tREFIpb 2");
      refuse(refi, 32'd1, "the self-refresh entry rule, W 10 at tREFIpb 1");
      accept(timing_addr(sp, EntryWait[k]), 32'd1, 32'd1);
    end
    foreach (EntryWait[k]) accept(timing_addr(sp, EntryWait[k]), '0, '0);
    accept(rp, 32'd10, 32'd10);
    refuse(rp, 32'd11, "the self-refresh entry rule, tRP 11 with every wait 0, taken as 1");

    // Back to the reset table, tREFIpb first
    accept(refi, reset_value[refi], reset_value[refi]);
    accept(rp, reset_value[rp], reset_value[rp]);
    foreach (EntryWait[k]) begin
      accept(timing_addr(sp, EntryWait[k]), reset_value[timing_addr(sp, EntryWait[k])],
             reset_value[timing_addr(sp, EntryWait[k])]);
    end
    accept(xsr, reset_value[xsr], reset_value[xsr]);
  endtask

  task mrw_fields(int sp);
    for (int entry = 0; entry < MrwEntries; entry++) begin
      ones_and_zeros(mrw_addr(sp, entry), 32'hC0FF_FFFF);
    end
  endtask

  // COUNTER SNAPSHOT
  // BUSY may read 1 until every port has answered, so it is left out of the
  // first read and polled.
  task snapshot(logic [31:0] data, logic [31:0] readback);
    logic [31:0] value;
    bit slverr;
    env.apb.write(REG_COUNTER_CTRL, data, slverr);
    writes_checked++;
    if (slverr) fy_tb_log::error("reg-map", $sformatf("COUNTER_CTRL write of %08h: PSLVERR", data));
    expected[REG_COUNTER_CTRL] = readback;
    known[REG_COUNTER_CTRL] = ~CounterBusy;
    check(REG_COUNTER_CTRL, $sformatf("after writing %08h", data));
    poll(REG_COUNTER_CTRL, CounterBusy, 0, 20us, value);
    if ((value & CounterBusy) != 0) begin
      fy_tb_log::error("reg-map", "COUNTER_CTRL.BUSY still set 20 us after a snapshot");
    end
    known[REG_COUNTER_CTRL] = '1;
    check(REG_COUNTER_CTRL, "after the snapshot");
  endtask

  // No beat has moved since reset, so every snapshot holds zeros.
  task counter_fields();
    snapshot('1, 32'h0000_0002);
    for (int port = 0; port < env.num_ports; port++) begin
      for (int offset = 'h20; offset <= 'h38; offset += 4) known[port_addr(port, offset)] = '1;
    end
    check_all("after a snapshot with CLEAR");
    accept(REG_COUNTER_CTRL, '0, '0);
    snapshot(32'h0000_0001, 32'h0000_0000);
    check_all("after a snapshot without CLEAR");
  endtask

  // COMMANDS
  task wait_cmd_taken();
    logic [31:0] status;
    poll(REG_STATUS, StatusCmdPending, 0, 20us, status);
    if ((status & StatusCmdPending) != 0) begin
      fy_tb_log::error("reg-map", $sformatf(
                       "STATUS.CMD_PENDING still set after 20 us, STATUS %08h", status));
    end
  endtask

  // A command the sequencer drops: no PSLVERR, then CMD_REFUSED.
  task cmd_dropped(logic [31:0] data, string why);
    logic [31:0] value;
    bit slverr;
    wait_cmd_taken();
    env.apb.write(REG_CMD_WORD, data, slverr);
    writes_checked++;
    if (slverr) fy_tb_log::error("reg-map", $sformatf("CMD %08h (%s): PSLVERR", data, why));
    poll(REG_INT_STATUS, IntCmdRefused, IntCmdRefused, 20us, value);
    if ((value & IntCmdRefused) == 0) begin
      fy_tb_log::error("reg-map", $sformatf(
                       "CMD %08h (%s): INT_STATUS.CMD_REFUSED not set within 20 us", data, why));
    end
    wait_cmd_taken();
    expected[REG_INT_STATUS] |= IntCmdRefused;
    check(REG_INT_STATUS, $sformatf("after CMD %08h", data));
    check(REG_CMD_WORD, $sformatf("after CMD %08h", data));
    accept(REG_INT_STATUS, IntCmdRefused, expected[REG_INT_STATUS] & ~IntCmdRefused);
  endtask

  // A CMD write that carries no command: no PSLVERR and no CMD_REFUSED.
  task cmd_ignored(logic [31:0] data, logic [3:0] strb, string why);
    bit slverr;
    wait_cmd_taken();
    env.apb.write(REG_CMD_WORD, data, slverr, strb);
    writes_checked++;
    if (slverr) fy_tb_log::error("reg-map", $sformatf("CMD %08h (%s): PSLVERR", data, why));
    #2us;
    check(REG_INT_STATUS, $sformatf("2 us after CMD %08h (%s)", data, why));
    check(REG_STATUS, $sformatf("2 us after CMD %08h (%s)", data, why));
  endtask

  task commands_before_init();
    cmd_ignored('0, 4'hF, "OP 0");
    cmd_ignored('1, 4'b1110, "PSTRB[0] low");
    cmd_dropped(32'h0000_0011, "a switch before INIT_DONE");
    cmd_dropped(32'h0000_0002, "a self-refresh entry before INIT_DONE");
    cmd_dropped('1, "a self-refresh exit outside self-refresh");
  endtask

  // INITIALIZATION
  // The tables take the device model's values, tREFIpb ahead of tXSR so that
  // no step breaks the interval rule.
  task initialize();
    logic [31:0] status;
    timing_t t;
    logic [31:0] values[TimingRegs];
    for (int sp = 0; sp < NUM_SP; sp++) begin
      logic [31:0] entry;
      t = env.dev_cfg.timing[sp];
      values = '{
          32'(t.t_rcd),
          32'(t.t_rp),
          32'(t.t_ras),
          32'(t.t_rtp),
          32'(t.t_wr),
          32'(t.t_rrd),
          32'(t.t_faw),
          32'(t.t_ccd_s),
          32'(t.t_ccd_l),
          32'(t.t_wtr),
          32'(t.t_rtw),
          32'(t.t_rfcpb),
          32'(t.t_rfcab),
          32'(t.t_pbr2pbr),
          32'(t.t_mrw),
          32'(t.t_mrd),
          32'(t.t_xp),
          32'(t.t_cke),
          32'(t.t_xsr),
          32'(t.t_sr),
          32'(t.t_refipb)
      };
      accept(timing_addr(sp, RefiIndex), values[RefiIndex], values[RefiIndex]);
      for (int k = 0; k < RefiIndex; k++) accept(timing_addr(sp, k), values[k], values[k]);
      entry = {1'b1, 1'b0, 6'd0, 8'd4, 8'(sp), 8'(env.dev_cfg.fsp_mr_addr)};
      accept(mrw_addr(sp, 0), entry, entry);
    end

    env.ctrl_value = CTRL_REFRESH_EN | CTRL_INIT_EN;
    accept(REG_CTRL, env.ctrl_value, env.ctrl_value);
    poll(REG_STATUS, StatusInitDone, StatusInitDone, env.init_timeout, status);
    if ((status & StatusInitDone) == 0) begin
      fy_tb_log::error("reg-map", $sformatf("STATUS.INIT_DONE not set after %0t", env.init_timeout
                       ));
      env.finish();
    end

    // Booted at SP0 with nothing else running
    expected[REG_STATUS] = StatusInitDone;
    known[REG_STATUS] = '1;
    expected[REG_INT_STATUS] = IntInitDone;
    check_all("after initialization");
  endtask

  task after_init();
    // Interrupt line and write-1-to-clear
    check_irq(1'b0, "INIT_DONE pending but not enabled");
    accept(REG_INT_ENABLE, IntInitDone, IntInitDone);
    check_irq(1'b1, "INIT_DONE pending and enabled");
    accept(REG_INT_STATUS, '0, IntInitDone);
    accept(REG_INT_STATUS, ~IntInitDone, IntInitDone);
    accept(REG_INT_STATUS, IntInitDone, '0);
    check_irq(1'b0, "INIT_DONE cleared");
    accept(REG_INT_ENABLE, '0, '0);

    // The active SP0 tables refuse writes, the others take them.
    refuse(timing_addr(0, 0), '1, "the active timing table");
    refuse(timing_addr(0, RefiIndex), '1, "the active timing table");
    refuse(mrw_addr(0, 7), '1, "the active MRW table");
    for (int sp = 1; sp < NUM_SP; sp++) begin
      logic [31:0] old_value;
      old_value = expected[timing_addr(sp, 0)];
      accept(timing_addr(sp, 0), '1, 32'h0000_00FF);
      accept(timing_addr(sp, 0), old_value, old_value);
      accept(mrw_addr(sp, 7), '1, 32'hC0FF_FFFF);
      accept(mrw_addr(sp, 7), '0, '0);
    end

    // Commands that the sequencer drops after INIT_DONE
    cmd_dropped(32'h0000_0031, "a switch to SP 3");
    cmd_dropped(32'h0000_0003, "a self-refresh exit outside self-refresh");
    cmd_ignored(32'h0000_0010, 4'hF, "OP 0");
  endtask

  // A CMD write with OP 0 or with PSTRB[0] low while a command is pending.
  // A slow PHY keeps a switch running, so a second command stays pending.
  task pending_commands();
    logic [31:0] status;
    bit slverr;
    int unsigned met;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) env.phy[ch].ack_delay_cycles = 2000;
    env.apb.write(REG_CMD_WORD, 32'h0000_0011, slverr);
    if (slverr) fy_tb_log::error("reg-map", "CMD switch to SP1: PSLVERR");
    poll(REG_STATUS, StatusSwitchBusy, StatusSwitchBusy, 20us, status);
    if ((status & StatusSwitchBusy) == 0) begin
      fy_tb_log::error("reg-map", "STATUS.SWITCH_BUSY not seen within 20 us of CMD");
    end

    met = 0;
    for (int k = 0; k < 4 && met < 2; k++) begin
      env.apb.write(REG_CMD_WORD, 32'h0000_0011, slverr);
      env.reg_read(REG_STATUS, status);
      if ((status & StatusCmdPending) == 0) continue;
      if (met == 0) begin
        env.apb.write(REG_CMD_WORD, 32'h0000_0010, slverr);
        if (slverr) fy_tb_log::error("reg-map", "CMD with OP 0 while CMD_PENDING: PSLVERR");
      end else begin
        env.apb.write(REG_CMD_WORD, 32'h0000_0011, slverr, 4'b1110);
        if (slverr) fy_tb_log::error("reg-map", "CMD with PSTRB[0] low while CMD_PENDING: PSLVERR");
      end
      writes_checked++;
      met++;
    end
    if (met < 2) begin
      fy_tb_log::error("reg-map", $sformatf("only %0d CMD writes met a pending command", met));
    end

    poll(REG_STATUS, StatusSwitchBusy | StatusCmdPending, 0, 400us, status);
    if ((status & (StatusSwitchBusy | StatusCmdPending)) != 0) begin
      fy_tb_log::error("reg-map", $sformatf("switch not finished after 400 us, STATUS %08h", status
                       ));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) env.phy[ch].ack_delay_cycles = 4;
  endtask

  virtual task body();
    build_map();
    release_resets();
    check_all("after reset");
    if (pending_case) begin
      initialize();
      pending_commands();
      return;
    end

    global_fields();
    settle_rule();
    watermark_rule();
    check_all("after the global writes");
    for (int port = 0; port < MAX_PORTS; port++) port_fields(port);
    check_all("after the port writes");
    for (int sp = 0; sp < NUM_SP; sp++) begin
      timing_fields(sp);
      mrw_fields(sp);
    end
    check_all("after the table writes");
    counter_fields();
    commands_before_init();
    check_all("before initialization");

    initialize();
    after_init();
    check_all("at the end");
    $display("%0t FIGURE reg-map: %0d reads, %0d accepted and %0d refused writes checked", $time,
             reads_checked, writes_checked, refusals_checked);
  endtask
endclass

function automatic fy_test fy_make_regs_test(string name, fy_tb_env env);
  fy_test_reg_map reg_map;
  case (name)
    "reg-map": begin
      reg_map = new(env);
      return reg_map;
    end
    "reg-map-cmd-pending": begin
      reg_map = new(env, 1);
      return reg_map;
    end
    default: return fy_make_spec_test(name, env);
  endcase
endfunction
