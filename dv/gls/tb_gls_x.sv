`timescale 1ps / 1ps

// Reset bench of the synthesized netlist, started from X.
module tb_gls_x;
  import fy_pkg::*;

`ifdef FY_P3RT
  localparam int NumGeneral = 2;
  localparam string Variant = "p3rt";
`else
  localparam int NumGeneral = 4;
  localparam string Variant = "p4";
`endif
  localparam int CmdW = $bits(phy_cmd_t);
  localparam int CmdLsb = CmdW - $bits(phy_cmd_e);  // cmd is the top field
  localparam int Slots = NUM_CHANNELS * 2;
  localparam int ApbAddrW = 12;
  localparam int MaxReports = 20;
  localparam int ApbTimeout = 64;  // pclk cycles

  // CTRL with REFRESH_EN, INIT_EN and BOOT_SP at the rate cclk runs at
  localparam logic [ApbAddrW-1:0] CtrlAddr = 'h000;
  localparam logic [31:0] CtrlInit = (32'(SP2) << 8) | (32'd1 << 5) | (32'd1 << 4);

  // CLOCKS
  // cclk stays at the boot set point, because the responder below answers a
  // clock generator request without changing the rate.
  localparam time CclkHalf = 6250ps;
  localparam time PclkHalf = 5000ps;
  localparam time AclkHalf = 1563ps;

  logic cclk = 1'b0;
  logic pclk = 1'b0;
  logic [3:0] aclk = '0;

  always #(CclkHalf) cclk = ~cclk;

  initial begin
    #(3700ps);
    forever #(PclkHalf) pclk = ~pclk;
  end

  // The port clocks differ in phase and, by a picosecond, in period.
  for (genvar p = 0; p < 4; p++) begin : g_aclk
    initial begin
      #(p * 811ps);
      forever #(AclkHalf + p * 1ps) aclk[p] = ~aclk[p];
    end
  end

  // RESETS
  logic cresetn = 1'b0;
  logic presetn = 1'b0;
  logic [3:0] aresetn = '0;

  // OUTPUTS UNDER CHECK
  logic [NumGeneral-1:0] awready;
  logic [NumGeneral-1:0] wready;
  logic [NumGeneral-1:0] bvalid;
  logic [NumGeneral-1:0] arready;
  logic [NumGeneral-1:0] rvalid;
  logic rt_arready;
  logic rt_rvalid;
  logic [Slots*CmdW-1:0] phy_cmd;
  logic [NUM_CHANNELS-1:0] phy_wr_valid;
  logic [NUM_CHANNELS-1:0] phy_req;
  logic clk_req;
  logic pready;
  logic irq;
  logic wake;

  // OTHER OUTPUTS
  logic [NumGeneral-1:0][AXI_ID_W-1:0] bid;
  logic [NumGeneral-1:0][1:0] bresp;
  logic [NumGeneral-1:0][AXI_ID_W-1:0] rid;
  logic [NumGeneral-1:0][AXI_DATA_W-1:0] rdata;
  logic [NumGeneral-1:0][1:0] rresp;
  logic [NumGeneral-1:0] rlast;
  logic [AXI_ID_W-1:0] rt_rid;
  logic [AXI_DATA_W-1:0] rt_rdata;
  logic [1:0] rt_rresp;
  logic rt_rlast;
  logic [31:0] prdata;
  logic pslverr;
  logic [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] phy_wr_data;
  logic [NUM_CHANNELS-1:0][AXI_STRB_W-1:0] phy_wr_strb;
  logic phy_req_type;
  logic [SP_W-1:0] phy_req_sp;
  logic [SP_W-1:0] clk_sp;
  logic clk_stop;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic [31:0] pwdata = '0;

  // HANDSHAKE RESPONDERS
  // Both acknowledges follow their request by a few cclk cycles, so the
  // start-up sequence runs past the first PHY and clock generator requests.
  logic [NUM_CHANNELS-1:0] phy_ack = '0;
  logic clk_ack = 1'b0;
  logic [3:0] phy_req_delay = '0;
  logic [3:0] clk_req_delay = '0;

  // Counted so that the log shows how far the start-up sequence got
  int unsigned phy_requests = 0;
  int unsigned clk_requests = 0;
  int unsigned row_commands = 0;
  logic [$bits(phy_cmd_e)-1:0] row_cmd;

  always @(posedge phy_req[0]) phy_requests++;
  always @(posedge clk_req) clk_requests++;
  always @(negedge cclk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      row_cmd = phy_cmd[channel*2*CmdW+CmdLsb+:$bits(phy_cmd_e)];
      if (!$isunknown(row_cmd) && row_cmd != CMD_NOP) row_commands++;
    end
  end

  always @(posedge cclk) begin
    phy_req_delay <= {phy_req_delay[2:0], (phy_req === '1)};
    clk_req_delay <= {clk_req_delay[2:0], (clk_req === 1'b1)};
    phy_ack <= {NUM_CHANNELS{phy_req_delay[3]}};
    clk_ack <= clk_req_delay[3];
  end

  // DUT
`ifdef FY_P3RT
  fy_lpddrc_p3rt u_dut (
      .cclk_i        (cclk),
      .cresetn_i     (cresetn),
      .pclk_i        (pclk),
      .presetn_i     (presetn),
      .aclk_i        (aclk[1:0]),
      .aresetn_i     (aresetn[1:0]),
      .rt_aclk_i     (aclk[2]),
      .rt_aresetn_i  (aresetn[2]),
      .s_awvalid_i   ('0),
      .s_awready_o   (awready),
      .s_awid_i      ('0),
      .s_awaddr_i    ('0),
      .s_awlen_i     ('0),
      .s_awsize_i    ('0),
      .s_awburst_i   ('0),
      .s_wvalid_i    ('0),
      .s_wready_o    (wready),
      .s_wdata_i     ('0),
      .s_wstrb_i     ('0),
      .s_wlast_i     ('0),
      .s_bvalid_o    (bvalid),
      .s_bready_i    ('1),
      .s_bid_o       (bid),
      .s_bresp_o     (bresp),
      .s_arvalid_i   ('0),
      .s_arready_o   (arready),
      .s_arid_i      ('0),
      .s_araddr_i    ('0),
      .s_arlen_i     ('0),
      .s_arsize_i    ('0),
      .s_arburst_i   ('0),
      .s_rvalid_o    (rvalid),
      .s_rready_i    ('1),
      .s_rid_o       (rid),
      .s_rdata_o     (rdata),
      .s_rresp_o     (rresp),
      .s_rlast_o     (rlast),
      .rt_arvalid_i  (1'b0),
      .rt_arready_o  (rt_arready),
      .rt_arid_i     ('0),
      .rt_araddr_i   ('0),
      .rt_arlen_i    ('0),
      .rt_arsize_i   ('0),
      .rt_arburst_i  ('0),
      .rt_aruser_i   ('0),
      .rt_rvalid_o   (rt_rvalid),
      .rt_rready_i   (1'b1),
      .rt_rid_o      (rt_rid),
      .rt_rdata_o    (rt_rdata),
      .rt_rresp_o    (rt_rresp),
      .rt_rlast_o    (rt_rlast),
      .rt_level_i    (8'hff),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (1'b1),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       ('1),
      .pprot_i       ('0),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .irq_o         (irq),
      .phy_cmd_o     (phy_cmd),
      .phy_wr_valid_o(phy_wr_valid),
      .phy_wr_data_o (phy_wr_data),
      .phy_wr_strb_o (phy_wr_strb),
      .phy_rd_valid_i('0),
      .phy_rd_data_i ('0),
      .phy_rd_err_i  ('0),
      .phy_req_o     (phy_req),
      .phy_req_type_o(phy_req_type),
      .phy_req_sp_o  (phy_req_sp),
      .phy_ack_i     (phy_ack),
      .clk_req_o     (clk_req),
      .clk_sp_o      (clk_sp),
      .clk_stop_o    (clk_stop),
      .clk_ack_i     (clk_ack),
      .wake_o        (wake)
  );
`else
  assign rt_arready = 1'b0;
  assign rt_rvalid  = 1'b0;

  fy_lpddrc_p4 u_dut (
      .cclk_i        (cclk),
      .cresetn_i     (cresetn),
      .pclk_i        (pclk),
      .presetn_i     (presetn),
      .aclk_i        (aclk),
      .aresetn_i     (aresetn),
      .s_awvalid_i   ('0),
      .s_awready_o   (awready),
      .s_awid_i      ('0),
      .s_awaddr_i    ('0),
      .s_awlen_i     ('0),
      .s_awsize_i    ('0),
      .s_awburst_i   ('0),
      .s_wvalid_i    ('0),
      .s_wready_o    (wready),
      .s_wdata_i     ('0),
      .s_wstrb_i     ('0),
      .s_wlast_i     ('0),
      .s_bvalid_o    (bvalid),
      .s_bready_i    ('1),
      .s_bid_o       (bid),
      .s_bresp_o     (bresp),
      .s_arvalid_i   ('0),
      .s_arready_o   (arready),
      .s_arid_i      ('0),
      .s_araddr_i    ('0),
      .s_arlen_i     ('0),
      .s_arsize_i    ('0),
      .s_arburst_i   ('0),
      .s_rvalid_o    (rvalid),
      .s_rready_i    ('1),
      .s_rid_o       (rid),
      .s_rdata_o     (rdata),
      .s_rresp_o     (rresp),
      .s_rlast_o     (rlast),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (1'b1),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       ('1),
      .pprot_i       ('0),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .irq_o         (irq),
      .phy_cmd_o     (phy_cmd),
      .phy_wr_valid_o(phy_wr_valid),
      .phy_wr_data_o (phy_wr_data),
      .phy_wr_strb_o (phy_wr_strb),
      .phy_rd_valid_i('0),
      .phy_rd_data_i ('0),
      .phy_rd_err_i  ('0),
      .phy_req_o     (phy_req),
      .phy_req_type_o(phy_req_type),
      .phy_req_sp_o  (phy_req_sp),
      .phy_ack_i     (phy_ack),
      .clk_req_o     (clk_req),
      .clk_sp_o      (clk_sp),
      .clk_stop_o    (clk_stop),
      .clk_ack_i     (clk_ack),
      .wake_o        (wake)
  );
`endif

  // CHECK
  int unsigned settle_cycles = 16;  // cclk cycles from release to the first check
  int unsigned check_cycles = 2000;  // cclk cycles checked after that
  int unsigned reset_cycles = 8;  // cclk cycles in reset
  bit checking = 1'b0;
  bit apb_done = 1'b0;
  int unsigned samples = 0;
  int unsigned unknown = 0;

  function automatic void report(input string name, input string value);
    unknown++;
    if (unknown <= MaxReports) begin
      $display("unknown at %0t ps: %s = %s", $time, name, value);
    end
  endfunction

  task automatic check_outputs();
    samples++;
    if ($isunknown(awready)) report("s_awready_o", $sformatf("%b", awready));
    if ($isunknown(wready)) report("s_wready_o", $sformatf("%b", wready));
    if ($isunknown(bvalid)) report("s_bvalid_o", $sformatf("%b", bvalid));
    if ($isunknown(arready)) report("s_arready_o", $sformatf("%b", arready));
    if ($isunknown(rvalid)) report("s_rvalid_o", $sformatf("%b", rvalid));
    if ($isunknown(rt_arready)) report("rt_arready_o", $sformatf("%b", rt_arready));
    if ($isunknown(rt_rvalid)) report("rt_rvalid_o", $sformatf("%b", rt_rvalid));
    for (int slot = 0; slot < Slots; slot++) begin
      if ($isunknown(phy_cmd[slot*CmdW+CmdLsb+:$bits(phy_cmd_e)])) begin
        report($sformatf("phy_cmd_o[%0d][%0d].cmd", slot / 2, slot % 2), $sformatf(
               "%b", phy_cmd[slot*CmdW+CmdLsb+:$bits(phy_cmd_e)]));
      end
    end
    if ($isunknown(phy_wr_valid)) report("phy_wr_valid_o", $sformatf("%b", phy_wr_valid));
    if ($isunknown(phy_req)) report("phy_req_o", $sformatf("%b", phy_req));
    if ($isunknown(clk_req)) report("clk_req_o", $sformatf("%b", clk_req));
    if ($isunknown(pready)) report("pready_o", $sformatf("%b", pready));
    if ($isunknown(irq)) report("irq_o", $sformatf("%b", irq));
    if ($isunknown(wake)) report("wake_o", $sformatf("%b", wake));
  endtask

  task automatic apb_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
    int unsigned waited = 0;

    repeat (4) @(posedge pclk);
    #1;
    psel   = 1'b1;
    paddr  = addr;
    pwdata = data;
    @(posedge pclk);
    #1;
    penable = 1'b1;
    do begin
      @(posedge pclk);
      waited++;
    end while (pready !== 1'b1 && waited < ApbTimeout);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    if (pready === 1'b1) begin
      apb_done = 1'b1;
      $display("CTRL write of %h done at %0t ps", data, $time);
    end else begin
      $display("CTRL write of %h not answered within %0d pclk cycles", data, ApbTimeout);
    end
  endtask

  // Each clock samples just after its falling edge, away from every rising
  // edge of the same clock.
  always @(negedge cclk) if (checking) #1 check_outputs();
  always @(negedge pclk) if (checking) #1 check_outputs();
  for (genvar p = 0; p < 4; p++) begin : g_check
    always @(negedge aclk[p]) if (checking) #1 check_outputs();
  end

  // SEQUENCE
  initial begin
    bit no_reset;

    void'($value$plusargs("settle_cycles=%d", settle_cycles));
    void'($value$plusargs("check_cycles=%d", check_cycles));
    no_reset = $test$plusargs("no_reset");

    // A run with +no_reset keeps every reset released from time zero, so
    // the registers never leave X and the check must report them.
    if (no_reset) begin
      cresetn = 1'b1;
      presetn = 1'b1;
      aresetn = '1;
    end

    repeat (reset_cycles) @(posedge cclk);
    #(1000ps);
    cresetn = 1'b1;
    presetn = 1'b1;
    aresetn = '1;
    $display("reset released at %0t ps", $time);

    // Starting initialization makes the block run its PHY and clock
    // generator handshakes, MRWs and REFab inside the checked window.
    fork
      begin
        repeat (settle_cycles) @(posedge cclk);
        checking = 1'b1;
        $display("checking from %0t ps, %0d cclk cycles after release", $time, settle_cycles);
        repeat (check_cycles) @(posedge cclk);
        checking = 1'b0;
      end
      apb_write(CtrlAddr, CtrlInit);
    join

    $display("PHY requests %0d, clock generator requests %0d, row slot commands %0d", phy_requests,
             clk_requests, row_commands);
    if (samples == 0) begin
      $display("FAIL gls-x-%s: no sample taken", Variant);
    end else if (!apb_done) begin
      $display("FAIL gls-x-%s: the CTRL write was not answered", Variant);
    end else if (unknown != 0) begin
      $display("FAIL gls-x-%s: %0d unknown values in %0d samples", Variant, unknown, samples);
    end else begin
      $display("PASS gls-x-%s: %0d samples over %0d cclk cycles from %0d cycles after release",
               Variant, samples, check_cycles, settle_cycles);
    end
    $finish;
  end

endmodule
