`timescale 1ps / 100fs

// Top-level testbench of the controller.
module tb_top;
  import fy_pkg::*;
  import fy_dev_pkg::*;
  import fy_tb_pkg::*;

`ifdef FY_P3RT
  localparam int NumGeneral = 2;
  localparam int NumPorts = 3;
`else
  localparam int NumGeneral = 4;
  localparam int NumPorts = 4;
`endif

  // CLOCKS
  // Each port clock runs near 320 MHz with its own period and phase, so no
  // two clocks keep a fixed relation.
  localparam time AclkHalfHigh[MAX_PORTS] = '{1562ps, 1563ps, 1561ps, 1564ps};
  localparam time AclkHalfLow[MAX_PORTS] = '{1563ps, 1563ps, 1562ps, 1564ps};
  localparam time AclkPhase[MAX_PORTS] = '{0ps, 811ps, 1597ps, 2333ps};

  logic [MAX_PORTS-1:0] aclk;
  logic pclk;

  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_aclk
    initial begin
      aclk[p] = 1'b0;
      #(AclkPhase[p]);
      forever begin
        #(AclkHalfLow[p]) aclk[p] = 1'b1;
        #(AclkHalfHigh[p]) aclk[p] = 1'b0;
      end
    end
  end

  initial begin
    pclk = 1'b0;
    #(3700ps);
    forever #(apb_if.pclk_half) pclk = ~pclk;
  end

  // INTERFACES
  fy_clk_if clk_if ();
  fy_tb_rst_if rst_if ();
  fy_apb_if apb_if (.pclk(pclk));
  fy_phy_if phy_if0 (.clk(clk_if.cclk));
  fy_phy_if phy_if1 (.clk(clk_if.cclk));
  fy_axi_if axi_if0 (.aclk(aclk[0]));
  fy_axi_if axi_if1 (.aclk(aclk[1]));
  fy_axi_if axi_if2 (.aclk(aclk[2]));
  fy_axi_if axi_if3 (.aclk(aclk[3]));

  fy_tb_clkgen u_clkgen (
      .clk_if(clk_if),
      .rst_if(rst_if)
  );

  // DUT SIGNALS
  phy_cmd_t [NUM_CHANNELS-1:0][1:0] phy_cmd;
  logic [NUM_CHANNELS-1:0] phy_wr_valid;
  logic [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] phy_wr_data;
  logic [NUM_CHANNELS-1:0][AXI_STRB_W-1:0] phy_wr_strb;
  logic [NUM_CHANNELS-1:0] phy_rd_valid;
  logic [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] phy_rd_data;
  logic [NUM_CHANNELS-1:0] phy_rd_err;
  logic [NUM_CHANNELS-1:0] phy_req;
  phy_req_e phy_req_type;
  logic [SP_W-1:0] phy_req_sp;
  logic [NUM_CHANNELS-1:0] phy_ack;

  logic [NumGeneral-1:0] aresetn;
  logic [NumGeneral-1:0] s_awvalid;
  logic [NumGeneral-1:0] s_awready;
  logic [NumGeneral-1:0][AXI_ID_W-1:0] s_awid;
  logic [NumGeneral-1:0][AXI_ADDR_W-1:0] s_awaddr;
  logic [NumGeneral-1:0][AXI_LEN_W-1:0] s_awlen;
  logic [NumGeneral-1:0][AXI_SIZE_W-1:0] s_awsize;
  logic [NumGeneral-1:0][1:0] s_awburst;
  logic [NumGeneral-1:0] s_wvalid;
  logic [NumGeneral-1:0] s_wready;
  logic [NumGeneral-1:0][AXI_DATA_W-1:0] s_wdata;
  logic [NumGeneral-1:0][AXI_STRB_W-1:0] s_wstrb;
  logic [NumGeneral-1:0] s_wlast;
  logic [NumGeneral-1:0] s_bvalid;
  logic [NumGeneral-1:0] s_bready;
  logic [NumGeneral-1:0][AXI_ID_W-1:0] s_bid;
  logic [NumGeneral-1:0][1:0] s_bresp;
  logic [NumGeneral-1:0] s_arvalid;
  logic [NumGeneral-1:0] s_arready;
  logic [NumGeneral-1:0][AXI_ID_W-1:0] s_arid;
  logic [NumGeneral-1:0][AXI_ADDR_W-1:0] s_araddr;
  logic [NumGeneral-1:0][AXI_LEN_W-1:0] s_arlen;
  logic [NumGeneral-1:0][AXI_SIZE_W-1:0] s_arsize;
  logic [NumGeneral-1:0][1:0] s_arburst;
  logic [NumGeneral-1:0] s_rvalid;
  logic [NumGeneral-1:0] s_rready;
  logic [NumGeneral-1:0][AXI_ID_W-1:0] s_rid;
  logic [NumGeneral-1:0][AXI_DATA_W-1:0] s_rdata;
  logic [NumGeneral-1:0][1:0] s_rresp;
  logic [NumGeneral-1:0] s_rlast;

  // PORT WIRING
  `define FY_TB_PORT(IDX, AXI)                   \
    assign aresetn[IDX]   = AXI.aresetn;         \
    assign s_awvalid[IDX] = AXI.awvalid;         \
    assign AXI.awready    = s_awready[IDX];      \
    assign s_awid[IDX]    = AXI.awid;            \
    assign s_awaddr[IDX]  = AXI.awaddr;          \
    assign s_awlen[IDX]   = AXI.awlen;           \
    assign s_awsize[IDX]  = AXI.awsize;          \
    assign s_awburst[IDX] = AXI.awburst;         \
    assign s_wvalid[IDX]  = AXI.wvalid;          \
    assign AXI.wready     = s_wready[IDX];       \
    assign s_wdata[IDX]   = AXI.wdata;           \
    assign s_wstrb[IDX]   = AXI.wstrb;           \
    assign s_wlast[IDX]   = AXI.wlast;           \
    assign AXI.bvalid     = s_bvalid[IDX];       \
    assign s_bready[IDX]  = AXI.bready;          \
    assign AXI.bid        = s_bid[IDX];          \
    assign AXI.bresp      = s_bresp[IDX];        \
    assign s_arvalid[IDX] = AXI.arvalid;         \
    assign AXI.arready    = s_arready[IDX];      \
    assign s_arid[IDX]    = AXI.arid;            \
    assign s_araddr[IDX]  = AXI.araddr;          \
    assign s_arlen[IDX]   = AXI.arlen;           \
    assign s_arsize[IDX]  = AXI.arsize;          \
    assign s_arburst[IDX] = AXI.arburst;         \
    assign AXI.rvalid     = s_rvalid[IDX];       \
    assign s_rready[IDX]  = AXI.rready;          \
    assign AXI.rid        = s_rid[IDX];          \
    assign AXI.rdata      = s_rdata[IDX];        \
    assign AXI.rresp      = s_rresp[IDX];        \
    assign AXI.rlast      = s_rlast[IDX];

  `FY_TB_PORT(0, axi_if0)
  `FY_TB_PORT(1, axi_if1)
`ifndef FY_P3RT
  `FY_TB_PORT(2, axi_if2)
  `FY_TB_PORT(3, axi_if3)
`endif
  `undef FY_TB_PORT

  // PHY AND CLOCK GENERATOR WIRING
  assign phy_if0.cmd = phy_cmd[0];
  assign phy_if1.cmd = phy_cmd[1];
  assign phy_if0.wr_valid = phy_wr_valid[0];
  assign phy_if1.wr_valid = phy_wr_valid[1];
  assign phy_if0.wr_data = phy_wr_data[0];
  assign phy_if1.wr_data = phy_wr_data[1];
  assign phy_if0.wr_strb = phy_wr_strb[0];
  assign phy_if1.wr_strb = phy_wr_strb[1];
  assign phy_rd_valid = {phy_if1.rd_valid, phy_if0.rd_valid};
  assign phy_rd_data = {phy_if1.rd_data, phy_if0.rd_data};
  assign phy_rd_err = {phy_if1.rd_err, phy_if0.rd_err};
  assign phy_if0.req = phy_req[0];
  assign phy_if1.req = phy_req[1];
  assign phy_if0.req_type = phy_req_type;
  assign phy_if1.req_type = phy_req_type;
  assign phy_if0.req_sp = phy_req_sp;
  assign phy_if1.req_sp = phy_req_sp;
  assign phy_ack = {phy_if1.ack, phy_if0.ack};

  // DUT
`ifdef FY_P3RT
  logic [7:0] rt_level;

  assign axi_if2.awready = 1'b0;
  assign axi_if2.wready = 1'b0;
  assign axi_if2.bvalid = 1'b0;
  assign axi_if2.bid = '0;
  assign axi_if2.bresp = '0;
  assign axi_if3.awready = 1'b0;
  assign axi_if3.wready = 1'b0;
  assign axi_if3.bvalid = 1'b0;
  assign axi_if3.bid = '0;
  assign axi_if3.bresp = '0;
  assign axi_if3.arready = 1'b0;
  assign axi_if3.rvalid = 1'b0;
  assign axi_if3.rid = '0;
  assign axi_if3.rdata = '0;
  assign axi_if3.rresp = '0;
  assign axi_if3.rlast = 1'b0;

  fy_lpddrc_p3rt u_dut (
      .cclk_i        (clk_if.cclk),
      .cresetn_i     (rst_if.cresetn),
      .pclk_i        (pclk),
      .presetn_i     (apb_if.presetn),
      .aclk_i        (aclk[1:0]),
      .aresetn_i     (aresetn),
      .rt_aclk_i     (aclk[2]),
      .rt_aresetn_i  (axi_if2.aresetn),
      .s_awvalid_i   (s_awvalid),
      .s_awready_o   (s_awready),
      .s_awid_i      (s_awid),
      .s_awaddr_i    (s_awaddr),
      .s_awlen_i     (s_awlen),
      .s_awsize_i    (s_awsize),
      .s_awburst_i   (s_awburst),
      .s_wvalid_i    (s_wvalid),
      .s_wready_o    (s_wready),
      .s_wdata_i     (s_wdata),
      .s_wstrb_i     (s_wstrb),
      .s_wlast_i     (s_wlast),
      .s_bvalid_o    (s_bvalid),
      .s_bready_i    (s_bready),
      .s_bid_o       (s_bid),
      .s_bresp_o     (s_bresp),
      .s_arvalid_i   (s_arvalid),
      .s_arready_o   (s_arready),
      .s_arid_i      (s_arid),
      .s_araddr_i    (s_araddr),
      .s_arlen_i     (s_arlen),
      .s_arsize_i    (s_arsize),
      .s_arburst_i   (s_arburst),
      .s_rvalid_o    (s_rvalid),
      .s_rready_i    (s_rready),
      .s_rid_o       (s_rid),
      .s_rdata_o     (s_rdata),
      .s_rresp_o     (s_rresp),
      .s_rlast_o     (s_rlast),
      .rt_arvalid_i  (axi_if2.arvalid),
      .rt_arready_o  (axi_if2.arready),
      .rt_arid_i     (axi_if2.arid),
      .rt_araddr_i   (axi_if2.araddr),
      .rt_arlen_i    (axi_if2.arlen),
      .rt_arsize_i   (axi_if2.arsize),
      .rt_arburst_i  (axi_if2.arburst),
      .rt_aruser_i   (axi_if2.aruser),
      .rt_rvalid_o   (axi_if2.rvalid),
      .rt_rready_i   (axi_if2.rready),
      .rt_rid_o      (axi_if2.rid),
      .rt_rdata_o    (axi_if2.rdata),
      .rt_rresp_o    (axi_if2.rresp),
      .rt_rlast_o    (axi_if2.rlast),
      .rt_level_i    (rt_level),
      .psel_i        (apb_if.psel),
      .penable_i     (apb_if.penable),
      .pwrite_i      (apb_if.pwrite),
      .paddr_i       (apb_if.paddr),
      .pwdata_i      (apb_if.pwdata),
      .pstrb_i       (apb_if.pstrb),
      .pprot_i       (apb_if.pprot),
      .prdata_o      (apb_if.prdata),
      .pready_o      (apb_if.pready),
      .pslverr_o     (apb_if.pslverr),
      .irq_o         (apb_if.irq),
      .phy_cmd_o     (phy_cmd),
      .phy_wr_valid_o(phy_wr_valid),
      .phy_wr_data_o (phy_wr_data),
      .phy_wr_strb_o (phy_wr_strb),
      .phy_rd_valid_i(phy_rd_valid),
      .phy_rd_data_i (phy_rd_data),
      .phy_rd_err_i  (phy_rd_err),
      .phy_req_o     (phy_req),
      .phy_req_type_o(phy_req_type),
      .phy_req_sp_o  (phy_req_sp),
      .phy_ack_i     (phy_ack),
      .clk_req_o     (clk_if.req),
      .clk_sp_o      (clk_if.sp),
      .clk_stop_o    (clk_if.stop),
      .clk_ack_i     (clk_if.ack),
      .wake_o        (clk_if.wake)
  );
`else
  fy_lpddrc_p4 u_dut (
      .cclk_i        (clk_if.cclk),
      .cresetn_i     (rst_if.cresetn),
      .pclk_i        (pclk),
      .presetn_i     (apb_if.presetn),
      .aclk_i        (aclk),
      .aresetn_i     (aresetn),
      .s_awvalid_i   (s_awvalid),
      .s_awready_o   (s_awready),
      .s_awid_i      (s_awid),
      .s_awaddr_i    (s_awaddr),
      .s_awlen_i     (s_awlen),
      .s_awsize_i    (s_awsize),
      .s_awburst_i   (s_awburst),
      .s_wvalid_i    (s_wvalid),
      .s_wready_o    (s_wready),
      .s_wdata_i     (s_wdata),
      .s_wstrb_i     (s_wstrb),
      .s_wlast_i     (s_wlast),
      .s_bvalid_o    (s_bvalid),
      .s_bready_i    (s_bready),
      .s_bid_o       (s_bid),
      .s_bresp_o     (s_bresp),
      .s_arvalid_i   (s_arvalid),
      .s_arready_o   (s_arready),
      .s_arid_i      (s_arid),
      .s_araddr_i    (s_araddr),
      .s_arlen_i     (s_arlen),
      .s_arsize_i    (s_arsize),
      .s_arburst_i   (s_arburst),
      .s_rvalid_o    (s_rvalid),
      .s_rready_i    (s_rready),
      .s_rid_o       (s_rid),
      .s_rdata_o     (s_rdata),
      .s_rresp_o     (s_rresp),
      .s_rlast_o     (s_rlast),
      .psel_i        (apb_if.psel),
      .penable_i     (apb_if.penable),
      .pwrite_i      (apb_if.pwrite),
      .paddr_i       (apb_if.paddr),
      .pwdata_i      (apb_if.pwdata),
      .pstrb_i       (apb_if.pstrb),
      .pprot_i       (apb_if.pprot),
      .prdata_o      (apb_if.prdata),
      .pready_o      (apb_if.pready),
      .pslverr_o     (apb_if.pslverr),
      .irq_o         (apb_if.irq),
      .phy_cmd_o     (phy_cmd),
      .phy_wr_valid_o(phy_wr_valid),
      .phy_wr_data_o (phy_wr_data),
      .phy_wr_strb_o (phy_wr_strb),
      .phy_rd_valid_i(phy_rd_valid),
      .phy_rd_data_i (phy_rd_data),
      .phy_rd_err_i  (phy_rd_err),
      .phy_req_o     (phy_req),
      .phy_req_type_o(phy_req_type),
      .phy_req_sp_o  (phy_req_sp),
      .phy_ack_i     (phy_ack),
      .clk_req_o     (clk_if.req),
      .clk_sp_o      (clk_if.sp),
      .clk_stop_o    (clk_if.stop),
      .clk_ack_i     (clk_if.ack),
      .wake_o        (clk_if.wake)
  );
`endif

  // DUT SIZES
  // A reduced build defines FY_TB_SIZES and sets these with -G. They go down
  // by defparam, so that the instance stays the same for the stand-in. The
  // netlist was synthesized at these sizes and takes no parameters, so its
  // build sets only the two that the testbench itself uses.
`ifdef FY_TB_SIZES
  parameter int unsigned DEPTH = QUEUE_DEPTH;
  parameter int unsigned MAX_READS = fy_pkg::MAX_READS;
`ifndef FY_GLS
  parameter int unsigned ROB_BANK_SLOTS = fy_pkg::ROB_BANK_SLOTS;
  parameter int unsigned CMD_FIFO_DEPTH = fy_port_pkg::CMD_FIFO_DEPTH;
  parameter int unsigned DATA_FIFO_DEPTH = fy_port_pkg::DATA_FIFO_DEPTH;
  parameter int unsigned READ_FIFO_DEPTH = fy_port_pkg::READ_FIFO_DEPTH;

  defparam u_dut.DEPTH = DEPTH, u_dut.MAX_READS = MAX_READS, u_dut.ROB_BANK_SLOTS = ROB_BANK_SLOTS,
      u_dut.CMD_FIFO_DEPTH = CMD_FIFO_DEPTH, u_dut.DATA_FIFO_DEPTH = DATA_FIFO_DEPTH,
      u_dut.READ_FIFO_DEPTH = READ_FIFO_DEPTH;
`endif
`endif

  // TEST
  initial begin
    fy_tb_env env;
    fy_test test;
    string test_name;
    int unsigned seed;

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $timeformat(-9, 3, " ns", 0);

    // RESETS FROM TIME 0
    // Every reset is driven high and then low within the first time step.
    // A reset whose random initial value is already low has no falling edge,
    // and the asynchronous flops would keep random contents until their
    // first clock edge.
    rst_if.cresetn  = 1'b1;
    apb_if.presetn  = 1'b1;
    axi_if0.aresetn = 1'b1;
    axi_if1.aresetn = 1'b1;
    axi_if2.aresetn = 1'b1;
    axi_if3.aresetn = 1'b1;
    // verilator lint_off ZERODLY
    #0;
    // verilator lint_on ZERODLY
    rst_if.cresetn = 1'b0;
    apb_if.presetn = 1'b0;
    axi_if0.aresetn = 1'b0;
    axi_if1.aresetn = 1'b0;
    axi_if2.aresetn = 1'b0;
    axi_if3.aresetn = 1'b0;
    rst_if.applied = 1'b1;

    env = new({"top-", test_name}, seed, NumPorts);
`ifdef FY_TB_SIZES
    env.set_sizes(DEPTH, MAX_READS);
`endif
`ifdef FY_P3RT
    env.read_only[2] = 1'b1;
    // Buffer level of the real-time master, in its own clock
    fork
      forever begin
        @(posedge aclk[2]);
        rt_level <= env.rt_level;
      end
    join_none
`endif
    env.axi_vif[0] = axi_if0;
    env.axi_vif[1] = axi_if1;
    env.axi_vif[2] = axi_if2;
    env.axi_vif[3] = axi_if3;
    env.apb_vif = apb_if;
    env.phy_vif[0] = phy_if0;
    env.phy_vif[1] = phy_if1;
    env.clk_vif = clk_if;
    env.rst_vif = rst_if;
    env.build();
    if ($test$plusargs("stand_in")) env.check_init_ready = 0;

    // Restart delay chosen by the test, taken at each clock request
    fork
      forever begin
        @(posedge clk_if.req);
        if (env.clk_restart_ns >= 0) u_clkgen.set_restart_ns(env.clk_restart_ns);
      end
    join_none

    test = fy_make_test(test_name, env);
    if (test == null) begin
      $display("FAIL top-%s seed=%0d: no such test", test_name, seed);
      $fatal(1, "unknown test");
    end
    test.run();
  end

  `include "fy_tb_cover.svh"

endmodule
