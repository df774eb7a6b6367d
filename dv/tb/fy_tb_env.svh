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
    join_none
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

  function void finish();
    int unsigned violations;
    int unsigned lost;
    string reason;
    lost = sb.check_empty();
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
