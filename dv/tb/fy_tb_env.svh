// REGISTER MAP
localparam logic [11:0] REG_CTRL = 12'h000;
localparam logic [11:0] REG_STATUS = 12'h004;
localparam logic [11:0] REG_WATERMARK = 12'h014;
localparam logic [11:0] REG_URGENCY = 12'h018;
localparam logic [11:0] REG_PAGE = 12'h01C;
localparam logic [11:0] REG_PORT_BASE = 12'h100;
localparam logic [11:0] REG_PORT_STRIDE = 12'h080;
localparam logic [11:0] REG_REGION_BASE = 12'h040;
localparam logic [11:0] REG_REGION_LIMIT = 12'h044;
localparam logic [11:0] REG_TIMING_BASE = 12'h400;
localparam logic [11:0] REG_MRW_BASE = 12'h600;

localparam logic [31:0] CTRL_ADMIT_EN = 32'h01;
localparam logic [31:0] CTRL_HASH_EN = 32'h02;
localparam logic [31:0] CTRL_REFRESH_EN = 32'h10;
localparam logic [31:0] CTRL_INIT_EN = 32'h20;
localparam logic [31:0] CTRL_RESET_VALUE = CTRL_REFRESH_EN;
localparam logic [31:0] STATUS_INIT_DONE = 32'h04;

// VARIANT
`ifdef FY_P3RT
localparam bit TB_P3RT = 1'b1;
`else
localparam bit TB_P3RT = 1'b0;
`endif

// WATERMARK AND PAGE RESET VALUES
localparam int unsigned WM_WR_HIGH = TB_P3RT ? 24 : 32;
localparam int unsigned WM_WR_LOW = 8;
localparam int unsigned WM_DRAIN_MIN = TB_P3RT ? 16 : 24;
localparam int unsigned WM_DRAIN_CYCLES = 64;
localparam logic [31:0] WATERMARK_RESET = {
  8'(WM_DRAIN_CYCLES), 2'b0, 6'(WM_DRAIN_MIN), 2'b0, 6'(WM_WR_LOW), 2'b0, 6'(WM_WR_HIGH)
};
localparam int unsigned RT_RESERVE_RESET = TB_P3RT ? 16 : 0;  // also the least value on P3RT
localparam int unsigned WM_RULE_ENTRIES = 48;  // queue counted by the watermark rule at any DEPTH

// Testbench around one controller: agents, models, checks and resets.
class fy_tb_env;
  string test_name;
  int unsigned seed;
  int num_ports;

  // INTERFACES
  virtual fy_axi_if axi_vif[MAX_PORTS];
  virtual fy_apb_if apb_vif;
  virtual fy_phy_if phy_vif[NUM_CHANNELS];
  virtual fy_clk_if clk_vif;
  virtual fy_tb_rst_if rst_vif;

  // COMPONENTS
  fy_ref_model model;
  fy_scoreboard sb;
  fy_axi_master master[MAX_PORTS];
  fy_apb_master apb;
  fy_dev_cfg dev_cfg;
  fy_device device[NUM_CHANNELS];
  fy_phy_model phy[NUM_CHANNELS];

  // SETTINGS
  logic [31:0] ctrl_value;
  longint unsigned watchdog_cycles = 20000;  // aclk cycles without a response
  time init_timeout = 200us;
  bit check_init_ready = 1;  // off only against the behavioural stand-in, which has no PHY side
  time time_limit = 20ms;
  int clk_restart_ns = -1;  // clock generator restart delay from its next request, -1 keeps it

  // INITIALIZATION WINDOWS FOR THE READY CHECK
  time ctrl_reset_start;
  bit ctrl_in_init;
  int unsigned refab_seen[NUM_CHANNELS];

  // DUT SIZES
  // A build at reduced sizes (FY_TB_SIZES) calls set_sizes() from tb_top.
  int unsigned queue_depth = QUEUE_DEPTH;
  int unsigned max_reads = MAX_READS;
  bit reduced_sizes = 0;
  int unsigned wr_high = WM_WR_HIGH;  // watermarks for the queue depth
  int unsigned wr_low = WM_WR_LOW;
  int unsigned rt_reserve_least = RT_RESERVE_RESET;  // reset and least PAGE.RT_RESERVE

  // WRITE RUNS AT THE PHY
  // A run is a sequence of WR column commands on one channel with no RD
  // between them. A read waits on a channel while the beats of accepted
  // reads for it outnumber its RD commands, so a read still in its port
  // counts as waiting.
  longint unsigned rd_issued[NUM_CHANNELS];
  longint unsigned wr_issued[NUM_CHANNELS];
  longint unsigned wr_behind_reads[NUM_CHANNELS];  // WR while a read waited
  longint unsigned runs_behind_reads[NUM_CHANNELS];  // wr_high - wr_low WRs, a read waiting throughout
  int unsigned longest_run[NUM_CHANNELS];  // with a read waiting throughout
  int unsigned longest_run_since[NUM_CHANNELS];  // the same from when a test clears it
  longint rd_lost[NUM_CHANNELS];  // left waiting at the last controller reset

  fy_axi_txn last_txn;  // last burst made by write_block
  bit read_only[MAX_PORTS];  // the real-time port of P3RT
  logic [7:0] rt_level = '0;  // buffer level driven on rt_level_i

  function new(string test_name, int unsigned seed, int num_ports);
    this.test_name = test_name;
    this.seed = seed;
    this.num_ports = num_ports;
    model = new();
    sb = new(model);
    ctrl_value = CTRL_RESET_VALUE;
    ctrl_in_init = 1;
    ctrl_reset_start = 0;
    foreach (rd_issued[ch]) begin
      rd_issued[ch] = 0;
      wr_issued[ch] = 0;
      wr_behind_reads[ch] = 0;
      runs_behind_reads[ch] = 0;
      rd_lost[ch] = 0;
      longest_run[ch] = 0;
      longest_run_since[ch] = 0;
    end
  endfunction

  function void set_sizes(int unsigned depth, int unsigned reads);
    queue_depth = depth;
    max_reads = reads;
    sb.max_reads = reads;
    reduced_sizes = depth < QUEUE_DEPTH || reads < MAX_READS;
    wr_high = scale_entries(WM_WR_HIGH);
    wr_low = scale_entries(WM_WR_LOW);
    if (wr_high < 2) wr_high = 2;
    if (wr_low >= wr_high) wr_low = wr_high - 1;
    rt_reserve_least = TB_P3RT ? depth / 3 : 0;
  endfunction

  // The watermark rule on WATERMARK and PAGE values
  function bit watermark_legal(logic [31:0] watermark, logic [31:0] page);
    int unsigned high;
    int unsigned low;
    int unsigned least;
    int unsigned reserve;
    high = int'(watermark[5:0]);
    low = int'(watermark[13:8]);
    least = int'(watermark[21:16]);
    reserve = int'(page[13:8]);
    return low < high && high + reserve <= WM_RULE_ENTRIES && least >= 1 && least <= high - low &&
        watermark[31:24] != 0 && reserve >= rt_reserve_least;
  endfunction

  // Reset entry count n of the 48-entry queue taken to queue_depth, rounded
  function int unsigned scale_entries(int unsigned n);
    return (n * queue_depth + QUEUE_DEPTH / 2) / QUEUE_DEPTH;
  endfunction

  // Port that takes a write meant for port, away from the read-only port.
  function int writer(int port);
    return read_only[port] ? port % 2 : port;
  endfunction

  function void build();
    for (int port = 0; port < num_ports; port++) begin
      master[port] = new(port, axi_vif[port], sb);
      master[port].verbose = $test$plusargs("trace");
      master[port].read_only = read_only[port];
    end
    apb = new(apb_vif);
    dev_cfg = new();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      device[ch] = new($sformatf("dev%0d", ch), phy_vif[ch], clk_vif, dev_cfg);
      phy[ch] = new($sformatf("phy%0d", ch), phy_vif[ch], device[ch], dev_cfg);
    end
  endfunction

  // RUN
  task start();
    apb.drive_idle();
    for (int port = 0; port < num_ports; port++) master[port].run();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      automatic int c = ch;
      fork
        device[c].run();
        phy[c].run();
      join_none
    end
    fork
      watchdog();
      init_monitor();
      write_run_monitor();
    join_none
  endtask

  task write_run_monitor();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      automatic int c = ch;
      fork
        begin
          int unsigned run;
          bit waited;
          longint waiting;
          run = 0;
          waited = 0;
          forever begin
            @(negedge phy_vif[c].clk);
            waiting = longint'(sb.read_beats[c]) - longint'(rd_issued[c]) - rd_lost[c];
            if (rst_vif.cresetn !== 1'b1) begin
              run = 0;
              continue;
            end
            if (phy_vif[c].cmd[1].cmd == CMD_RD) begin
              rd_issued[c]++;
              run = 0;
            end else if (phy_vif[c].cmd[1].cmd == CMD_WR) begin
              wr_issued[c]++;
              if (waiting > 0) wr_behind_reads[c]++;
              waited = (run == 0 || waited) && waiting > 0;
              run++;
              if (waited && run > longest_run[c]) longest_run[c] = run;
              if (waited && run > longest_run_since[c]) longest_run_since[c] = run;
              if (waited && run == wr_high - wr_low) runs_behind_reads[c]++;
            end
          end
        end
      join_none
    end
  endtask

  // A port must not accept AW or AR while the controller is in reset or not
  // yet initialized, except at the first two aclk edges after cresetn_i
  // falls. The end of initialization is the REFab it issues on both channels.
  task init_monitor();
    fork
      forever begin
        @(negedge rst_vif.cresetn);
        ctrl_in_init = 1;
        ctrl_reset_start = $time;
        foreach (refab_seen[ch]) refab_seen[ch] = 0;
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        automatic int c = ch;
        fork
          forever begin
            @(negedge phy_vif[c].clk);
            if (rst_vif.cresetn === 1'b1 && phy_vif[c].cmd[0].cmd == CMD_REFAB) refab_seen[c]++;
            if (ctrl_in_init && refab_seen[0] > 0 && refab_seen[1] > 0) begin
              ctrl_in_init = 0;
              sb.ctrl_in_init = 0;
            end
          end
        join_none
      end
      for (int port = 0; port < num_ports; port++) begin
        automatic int p = port;
        fork
          forever begin
            @(negedge axi_vif[p].aclk);
            sb.count_edge(p, axi_vif[p].edge_time_q);
            if (check_init_ready && ctrl_in_init && axi_vif[p].edge_time_q > ctrl_reset_start &&
                (axi_vif[p].aw_fire || axi_vif[p].ar_fire) &&
                !(ctrl_reset_start > 0 && sb.edges_after_fall[p] <= 2 &&
                  axi_vif[p].edge_time_q <= edge_limit(p))) begin
              fy_tb_log::error($sformatf("p%0d", p), $sformatf(
                               "address accepted at %0t, after the second aclk edge from cresetn_i falling and before the controller finished initialization",
                               axi_vif[p].edge_time_q));
            end
            sb.note_shown(p, 0, axi_vif[p].edge_time_q, axi_vif[p].bvalid === 1'b1,
                          axi_vif[p].b_fire === 1'b1);
            sb.note_shown(p, 1, axi_vif[p].edge_time_q, axi_vif[p].rvalid === 1'b1,
                          axi_vif[p].r_fire === 1'b1);
          end
        join_none
      end
    join_none
  endtask

  // Second aclk edge of port after the last fall of cresetn_i, or the
  // current time while that edge has not come yet.
  function time edge_limit(int port);
    if (sb.okay_limit[port].exists(sb.fall_index)) return sb.okay_limit[port][sb.fall_index];
    return $time;
  endfunction

  function int queued();
    int total;
    total = 0;
    for (int port = 0; port < num_ports; port++) begin
      total += master[port].aw_queue.size() + master[port].ar_queue.size();
    end
    return total;
  endfunction

  // Work offered to or held by the block.
  function bit busy();
    if (sb.outstanding() > 0) return 1;
    for (int port = 0; port < num_ports; port++) begin
      if (!master[port].idle() && axi_vif[port].aresetn === 1'b1) return 1;
    end
    return 0;
  endfunction

  task watchdog();
    longint unsigned quiet;
    time last;
    quiet = 0;
    last  = sb.last_progress;
    forever begin
      @(negedge axi_vif[0].aclk);
      if (sb.last_progress != last || !busy()) begin
        last  = sb.last_progress;
        quiet = 0;
      end else begin
        quiet++;
      end
      if (quiet == watchdog_cycles) begin
        fy_tb_log::error("watchdog", $sformatf(
                         "no progress for %0d cycles with %0d transactions outstanding, %0d queued",
                         watchdog_cycles,
                         sb.outstanding(),
                         queued()
                         ));
        finish();
      end
      if ($time > time_limit) begin
        fy_tb_log::error("watchdog", $sformatf("simulated time limit %0t reached", time_limit));
        finish();
      end
    end
  endtask

  // REGISTERS
  task reg_write(logic [11:0] addr, logic [31:0] data, bit expect_error = 0);
    bit slverr;
    apb.write(addr, data, slverr);
    if (slverr != expect_error) begin
      fy_tb_log::error(
          "apb", $sformatf(
          "write %03h = %08h: PSLVERR %0b, expected %0b", addr, data, slverr, expect_error));
    end
  endtask

  task reg_read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
    bit slverr;
    apb.read(addr, data, slverr);
    if (slverr != expect_error) begin
      fy_tb_log::error("apb", $sformatf(
                       "read %03h: PSLVERR %0b, expected %0b", addr, slverr, expect_error));
    end
  endtask

  task set_ctrl(logic [31:0] value);
    ctrl_value = value;
    reg_write(REG_CTRL, value);
  endtask

  task write_region(int port, int n, bit enable, bit read_ok, bit write_ok, logic [19:0] base_page,
                    logic [19:0] limit_page);
    logic [31:0] base_value;
    logic [11:0] offset;
    offset = REG_PORT_BASE + REG_PORT_STRIDE * 12'(port) + 12'(8 * n);
    base_value = {1'b0, write_ok, read_ok, enable, 8'h0, base_page};
    reg_write(offset + REG_REGION_LIMIT, {12'h0, limit_page});
    model.write_region_limit(port, n, {12'h0, limit_page}, $time);
    reg_write(offset + REG_REGION_BASE, base_value);
    model.write_region_base(port, n, base_value, $time);
  endtask

  // Timing tables from the device configuration, so both sides agree.
  task program_timing();
    timing_t t;
    logic [31:0] values[$];
    for (int sp = 0; sp < NUM_SP; sp++) begin
      t = dev_cfg.timing[sp];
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
      foreach (values[k]) reg_write(REG_TIMING_BASE + 12'(sp * 'h80 + 4 * k), values[k]);
    end
  endtask

  // One MRW per table that names its set point to the device, before the
  // clock change, with a few cycles of delay.
  task program_mrw();
    logic [31:0] entry;
    for (int sp = 0; sp < NUM_SP; sp++) begin
      entry = {1'b1, 1'b0, 6'd0, 8'd4, 8'(sp), 8'(dev_cfg.fsp_mr_addr)};
      reg_write(REG_MRW_BASE + 12'(sp * 'h40), entry);
    end
  endtask

  task wait_init_done();
    logic [31:0] status;
    time started;
    started = $time;
    do begin
      #1us;
      reg_read(REG_STATUS, status);
    end while ((status & STATUS_INIT_DONE) == 0 && $time - started < init_timeout);
    if ((status & STATUS_INIT_DONE) == 0) begin
      fy_tb_log::error("init", $sformatf("STATUS.INIT_DONE not set after %0t", init_timeout));
      finish();
    end
  endtask

  // The reset WR_HIGH of the variant is never reached in a smaller queue, so
  // the watermarks are scaled to its depth. DRAIN_MIN is their difference, as
  // at reset, and DRAIN_CYCLES keeps its reset value. PAGE.RT_RESERVE is left
  // at its reset value, a third of the queue on P3RT, and the write is
  // checked against the rule first so that a bad scaling reads as such.
  task program_scaled_watermarks();
    logic [31:0] value;
    logic [31:0] readback;
    reg_read(REG_PAGE, readback);
    if (readback[13:8] !== 6'(rt_reserve_least)) begin
      fy_tb_log::error("apb", $sformatf(
                       "PAGE reads %08h at reset, expected RT_RESERVE %0d for %0d entries",
                       readback, rt_reserve_least, queue_depth));
    end
    value = {8'(WM_DRAIN_CYCLES), 2'b0, 6'(wr_high - wr_low), 2'b0, 6'(wr_low), 2'b0, 6'(wr_high)};
    if (!watermark_legal(value, {18'h0, 6'(rt_reserve_least), 8'h0})) begin
      fy_tb_log::error("init", $sformatf(
                       "scaled WATERMARK %08h breaks the watermark rule with RT_RESERVE %0d",
                       value, rt_reserve_least));
    end
    reg_write(REG_WATERMARK, value);
    reg_read(REG_WATERMARK, readback);
    if (readback !== value) begin
      fy_tb_log::error("apb", $sformatf("WATERMARK reads %08h after writing %08h", readback, value));
    end
    fy_tb_log::info("init", $sformatf(
                    "queue of %0d entries: WR_HIGH %0d, WR_LOW %0d, DRAIN_MIN %0d, RT_RESERVE %0d",
                    queue_depth, wr_high, wr_low, wr_high - wr_low, rt_reserve_least));
  endtask

  // Reset release, initialization and admission.
  task bringup(bit hash = 0);
    logic [31:0] value;
    rst_vif.cresetn = 1'b0;
    apb_vif.presetn = 1'b0;
    for (int port = 0; port < num_ports; port++) axi_vif[port].aresetn = 1'b0;
    #200ns;
    apb_vif.presetn = 1'b1;
    for (int port = 0; port < num_ports; port++) axi_vif[port].aresetn = 1'b1;
    rst_vif.cresetn = 1'b1;
    #100ns;
    program_timing();
    program_mrw();
    set_ctrl(CTRL_REFRESH_EN | CTRL_INIT_EN | (hash ? CTRL_HASH_EN : 0));
    wait_init_done();
    if (reduced_sizes && !$test$plusargs("reset_watermarks")) program_scaled_watermarks();
    set_ctrl(ctrl_value | CTRL_ADMIT_EN);
    reg_read(REG_CTRL, value);
    if (value !== ctrl_value) begin
      fy_tb_log::error("apb", $sformatf("CTRL reads %08h after writing %08h", value, ctrl_value));
    end
    reg_read(REG_STATUS, value);
    fy_tb_log::info("init", $sformatf("initialized, STATUS %08h", value));
  endtask

  // Controller reset alone. The devices stop their refresh deadlines until
  // the next initialization, and the scoreboard accepts SLVERR for
  // everything outstanding.
  function void ctrl_reset_assert();
    rst_vif.cresetn = 1'b0;
    sb.ctrl_reset($time);
    foreach (rd_issued[ch]) rd_lost[ch] = longint'(sb.read_beats[ch]) - longint'(rd_issued[ch]);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) device[ch].controller_reset();
  endfunction

  task wait_all_idle();
    for (int port = 0; port < num_ports; port++) master[port].wait_idle();
  endtask

  // PORT HELPERS
  task write_block(int port, logic [AXI_ADDR_W-1:0] addr, logic [AXI_DATA_W-1:0] data,
                   logic [AXI_ID_W-1:0] id = 0, bit wait_done = 1, bit first = 0);
    fy_axi_txn txn;
    txn = new();
    txn.write = 1;
    txn.id = id;
    txn.addr = addr;
    txn.len = 0;
    txn.wdata.push_back(data);
    txn.wstrb.push_back('1);
    last_txn = txn;
    master[port].submit(txn, first);
    if (wait_done) master[port].wait_done(txn);
  endtask

  task read_block(int port, logic [AXI_ADDR_W-1:0] addr, output fy_axi_txn txn,
                  input logic [AXI_ID_W-1:0] id = 0, input bit wait_done = 1, input bit first = 0);
    txn = new();
    txn.write = 0;
    txn.id = id;
    txn.addr = addr;
    txn.len = 0;
    master[port].submit(txn, first);
    if (wait_done) master[port].wait_done(txn);
  endtask

  // Writes every block of [base, base + bytes) with full strobes, so reads of
  // the pool compare against defined data.
  task fill(logic [AXI_ADDR_W-1:0] base, int unsigned bytes);
    fy_axi_txn txn;
    int port;
    port = 0;
    for (int unsigned offset = 0; offset < bytes; offset += 512) begin
      txn = new();
      txn.write = 1;
      txn.id = AXI_ID_W'(port);
      txn.addr = base + offset;
      txn.len = AXI_LEN_W'(((bytes - offset) >= 512 ? 512 : (bytes - offset)) / 32 - 1);
      txn.fill_payload(0);
      master[writer(port)].submit(txn);
      port = (port + 1) % num_ports;
    end
    wait_all_idle();
  endtask

  // END OF TEST
  task drain();
    wait_all_idle();
  endtask

  // Write runs and read limits, printed by every test
  function void report_queue_figures();
    string text;
    string part;
    text = "";
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      part = $sformatf(
          "ch%0d WR %0d, %0d while a read waited, %0d runs of %0d behind reads, longest %0d", ch,
          wr_issued[ch], wr_behind_reads[ch], runs_behind_reads[ch], wr_high - wr_low,
          longest_run[ch]);
      text = (ch == 0) ? part : {text, "; ", part};
    end
    fy_tb_log::info("writes", text);
    text = "";
    for (int port = 0; port < num_ports; port++) begin
      part = $sformatf("p%0d peak %0d, %0d ARs at the limit", port, sb.peak_reads[port],
                       sb.n_at_read_limit[port]);
      text = (port == 0) ? part : {text, "; ", part};
    end
    fy_tb_log::info("reads", $sformatf("limit %0d per port: %s", sb.max_reads, text));
  endfunction

  function longint unsigned total_at_read_limit();
    total_at_read_limit = 0;
    for (int port = 0; port < num_ports; port++) total_at_read_limit += sb.n_at_read_limit[port];
  endfunction

  function void finish();
    int unsigned violations;
    int unsigned lost;
    string reason;
    lost = sb.check_empty();
    report_queue_figures();
    violations = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      violations += device[ch].violations;
      device[ch].report();
    end
    for (int port = 0; port < num_ports; port++) begin
      if (axi_vif[port].ready_in_reset != 0) begin
        fy_tb_log::error(
            $sformatf("p%0d", port), $sformatf(
            "READY or VALID high in %0d cycles of port reset", axi_vif[port].ready_in_reset));
      end
    end
    $display(
        "%0t %s: R beats %0d (SLVERR %0d, data checked %0d, %0d of %0d bytes defined), B %0d (SLVERR %0d)",
        $time, test_name, sb.n_r_beats, sb.n_r_slverr, sb.n_data_checked, model.bytes_defined,
        model.bytes_read, sb.n_b, sb.n_b_slverr);
    reason = "";
    if (violations > 0) reason = $sformatf("%0d device violations", violations);
    if (fy_tb_log::errors > 0) begin
      if (reason != "") reason = {reason, ", "};
      reason = {
        reason,
        $sformatf("%0d testbench errors, first: %s", fy_tb_log::errors, fy_tb_log::first_error)
      };
    end
    if (reason == "") begin
      $display("PASS %s seed=%0d", test_name, seed);
      $finish;
    end else begin
      $display("FAIL %s seed=%0d: %s", test_name, seed, reason);
      $fatal(1, "test failed");
    end
  endfunction
endclass
