// Four general AXI4 ports.
module fy_lpddrc_p4
  import fy_pkg::*;
#(
    parameter int unsigned APB_ADDR_W = 12,
    // Queue and port sizes, the package values by default
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned DEPTH = QUEUE_DEPTH,
    parameter int unsigned MAX_READS = fy_pkg::MAX_READS,
    parameter int unsigned ROB_BANK_SLOTS = fy_pkg::ROB_BANK_SLOTS,
    parameter int unsigned CMD_FIFO_DEPTH = fy_port_pkg::CMD_FIFO_DEPTH,
    parameter int unsigned DATA_FIFO_DEPTH = fy_port_pkg::DATA_FIFO_DEPTH,
    parameter int unsigned READ_FIFO_DEPTH = fy_port_pkg::READ_FIFO_DEPTH
    /* verilator lint_on VARHIDDEN */
) (
    // CLOCKS AND RESETS
    input logic cclk_i,
    input logic cresetn_i,
    input logic pclk_i,
    input logic presetn_i,
    input logic [4-1:0] aclk_i,
    input logic [4-1:0] aresetn_i,
    // AXI PORTS 0 TO 3
    input logic [3:0] s_awvalid_i,
    output logic [3:0] s_awready_o,
    input logic [3:0][AXI_ID_W-1:0] s_awid_i,
    input logic [3:0][AXI_ADDR_W-1:0] s_awaddr_i,
    input logic [3:0][AXI_LEN_W-1:0] s_awlen_i,
    input logic [3:0][AXI_SIZE_W-1:0] s_awsize_i,
    input logic [3:0][1:0] s_awburst_i,
    input logic [3:0] s_wvalid_i,
    output logic [3:0] s_wready_o,
    input logic [3:0][AXI_DATA_W-1:0] s_wdata_i,
    input logic [3:0][AXI_STRB_W-1:0] s_wstrb_i,
    input logic [3:0] s_wlast_i,
    output logic [3:0] s_bvalid_o,
    input logic [3:0] s_bready_i,
    output logic [3:0][AXI_ID_W-1:0] s_bid_o,
    output logic [3:0][1:0] s_bresp_o,
    input logic [3:0] s_arvalid_i,
    output logic [3:0] s_arready_o,
    input logic [3:0][AXI_ID_W-1:0] s_arid_i,
    input logic [3:0][AXI_ADDR_W-1:0] s_araddr_i,
    input logic [3:0][AXI_LEN_W-1:0] s_arlen_i,
    input logic [3:0][AXI_SIZE_W-1:0] s_arsize_i,
    input logic [3:0][1:0] s_arburst_i,
    output logic [3:0] s_rvalid_o,
    input logic [3:0] s_rready_i,
    output logic [3:0][AXI_ID_W-1:0] s_rid_o,
    output logic [3:0][AXI_DATA_W-1:0] s_rdata_o,
    output logic [3:0][1:0] s_rresp_o,
    output logic [3:0] s_rlast_o,
    // APB
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,
    output logic irq_o,
    // PHY AND CLOCK GENERATOR
    output phy_cmd_t [NUM_CHANNELS-1:0][1:0] phy_cmd_o,
    output logic [NUM_CHANNELS-1:0] phy_wr_valid_o,
    output logic [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] phy_wr_data_o,
    output logic [NUM_CHANNELS-1:0][AXI_STRB_W-1:0] phy_wr_strb_o,
    input logic [NUM_CHANNELS-1:0] phy_rd_valid_i,
    input logic [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] phy_rd_data_i,
    input logic [NUM_CHANNELS-1:0] phy_rd_err_i,
    output logic [NUM_CHANNELS-1:0] phy_req_o,
    output phy_req_e phy_req_type_o,
    output logic [SP_W-1:0] phy_req_sp_o,
    input logic [NUM_CHANNELS-1:0] phy_ack_i,
    output logic clk_req_o,
    output logic [SP_W-1:0] clk_sp_o,
    output logic clk_stop_o,
    input logic clk_ack_i,
    output logic wake_o
);

  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned RT_PORT = MAX_PORTS;

  // CORE VIEW
  logic    [NUM_PORTS-1:0] aw_valid;
  logic    [NUM_PORTS-1:0] aw_ready;
  axi_aw_t [NUM_PORTS-1:0] aw;
  logic    [NUM_PORTS-1:0] w_valid;
  logic    [NUM_PORTS-1:0] w_ready;
  axi_w_t  [NUM_PORTS-1:0] w;
  logic    [NUM_PORTS-1:0] b_valid;
  logic    [NUM_PORTS-1:0] b_ready;
  axi_b_t  [NUM_PORTS-1:0] b;
  logic    [NUM_PORTS-1:0] ar_valid;
  logic    [NUM_PORTS-1:0] ar_ready;
  axi_ar_t [NUM_PORTS-1:0] ar;
  logic    [NUM_PORTS-1:0] r_valid;
  logic    [NUM_PORTS-1:0] r_ready;
  axi_r_t  [NUM_PORTS-1:0] r;

  for (genvar p = 0; p < 4; p++) begin : g_s
    localparam int unsigned Idx = p;

    assign aw[Idx].id = s_awid_i[p];
    assign aw[Idx].addr = s_awaddr_i[p];
    assign aw[Idx].len = s_awlen_i[p];
    assign aw[Idx].size = s_awsize_i[p];
    assign aw[Idx].burst = axi_burst_e'(s_awburst_i[p]);
    assign ar[Idx].id = s_arid_i[p];
    assign ar[Idx].addr = s_araddr_i[p];
    assign ar[Idx].len = s_arlen_i[p];
    assign ar[Idx].size = s_arsize_i[p];
    assign ar[Idx].burst = axi_burst_e'(s_arburst_i[p]);
    assign ar[Idx].user = '0;
    assign aw_valid[Idx] = s_awvalid_i[p];
    assign s_awready_o[p] = aw_ready[Idx];
    assign w_valid[Idx] = s_wvalid_i[p];
    assign s_wready_o[p] = w_ready[Idx];
    assign w[Idx].data = s_wdata_i[p];
    assign w[Idx].strb = s_wstrb_i[p];
    assign w[Idx].last = s_wlast_i[p];
    assign s_bvalid_o[p] = b_valid[Idx];
    assign b_ready[Idx] = s_bready_i[p];
    assign s_bid_o[p] = b[Idx].id;
    assign s_bresp_o[p] = b[Idx].resp;
    assign ar_valid[Idx] = s_arvalid_i[p];
    assign s_arready_o[p] = ar_ready[Idx];
    assign s_rvalid_o[p] = r_valid[Idx];
    assign r_ready[Idx] = s_rready_i[p];
    assign s_rid_o[p] = r[Idx].id;
    assign s_rdata_o[p] = r[Idx].data;
    assign s_rresp_o[p] = r[Idx].resp;
    assign s_rlast_o[p] = r[Idx].last;
  end

  fy_lpddrc #(
      .NUM_PORTS      (NUM_PORTS),
      .RT_PORT        (RT_PORT),
      .DEPTH          (DEPTH),
      .APB_ADDR_W     (APB_ADDR_W),
      .MAX_READS      (MAX_READS),
      .ROB_BANK_SLOTS (ROB_BANK_SLOTS),
      .CMD_FIFO_DEPTH (CMD_FIFO_DEPTH),
      .DATA_FIFO_DEPTH(DATA_FIFO_DEPTH),
      .READ_FIFO_DEPTH(READ_FIFO_DEPTH)
  ) u_core (
      .cclk_i        (cclk_i),
      .cresetn_i     (cresetn_i),
      .pclk_i        (pclk_i),
      .presetn_i     (presetn_i),
      .aclk_i        (aclk_i),
      .aresetn_i     (aresetn_i),
      .aw_valid_i    (aw_valid),
      .aw_ready_o    (aw_ready),
      .aw_i          (aw),
      .w_valid_i     (w_valid),
      .w_ready_o     (w_ready),
      .w_i           (w),
      .b_valid_o     (b_valid),
      .b_ready_i     (b_ready),
      .b_o           (b),
      .ar_valid_i    (ar_valid),
      .ar_ready_o    (ar_ready),
      .ar_i          (ar),
      .r_valid_o     (r_valid),
      .r_ready_i     (r_ready),
      .r_o           (r),
      .rt_level_i    ('0),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o),
      .phy_cmd_o     (phy_cmd_o),
      .phy_wr_valid_o(phy_wr_valid_o),
      .phy_wr_data_o (phy_wr_data_o),
      .phy_wr_strb_o (phy_wr_strb_o),
      .phy_rd_valid_i(phy_rd_valid_i),
      .phy_rd_data_i (phy_rd_data_i),
      .phy_rd_err_i  (phy_rd_err_i),
      .phy_req_o     (phy_req_o),
      .phy_req_type_o(phy_req_type_o),
      .phy_req_sp_o  (phy_req_sp_o),
      .phy_ack_i     (phy_ack_i),
      .clk_req_o     (clk_req_o),
      .clk_sp_o      (clk_sp_o),
      .clk_stop_o    (clk_stop_o),
      .clk_ack_i     (clk_ack_i),
      .wake_o        (wake_o)
  );

endmodule
