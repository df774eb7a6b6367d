// Behavioural stand-in with the ports of fy_lpddrc_p4, for the testbench self-test only.
module fy_lpddrc_p4
  import fy_pkg::*;
#(
    parameter int unsigned APB_ADDR_W = 12
) (
    input logic cclk_i,
    input logic cresetn_i,
    input logic pclk_i,
    input logic presetn_i,
    input logic [4-1:0] aclk_i,
    input logic [4-1:0] aresetn_i,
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

  // PHY SIDE IDLE
  assign phy_cmd_o = '0;
  assign phy_wr_valid_o = '0;
  assign phy_wr_data_o = '0;
  assign phy_wr_strb_o = '0;
  assign phy_req_o = '0;
  assign phy_req_type_o = PHY_REQ_INIT;
  assign phy_req_sp_o = '0;
  assign clk_req_o = 1'b0;
  assign clk_sp_o = '0;
  assign clk_stop_o = 1'b0;
  assign wake_o = 1'b1;
  assign irq_o = 1'b0;

  // REGISTERS
  logic [31:0] regs[1024];
  // FAULTS FOR THE SELF-TEST
  // 1 flips a bit of the fifth read beat, 2 drops the third B, 3 ignores
  // regions on reads, 4 never sets RLAST, 5 mixes two writes in one block.
  int unsigned fault_mode;
  int unsigned read_beats;
  int unsigned b_count;

  function automatic bit region_pass(int port, logic [31:0] addr, bit write);
    logic [31:0] base;
    logic [31:0] limit;
    for (int n = 0; n < 8; n++) begin
      base  = regs[(32'h100+32'h80*port+32'h40+8*n)>>2];
      limit = regs[(32'h100+32'h80*port+32'h44+8*n)>>2];
      if (base[28] && addr[31:12] >= base[19:0] && addr[31:12] <= limit[19:0] &&
          (write ? base[30] : base[29])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void reset_regs();
    foreach (regs[k]) regs[k] = '0;
    regs[0] = 32'h10;
    for (int port = 0; port < 4; port++) begin
      regs[(32'h100+32'h80*port+32'h40)>>2] = 32'h7000_0000;
      regs[(32'h100+32'h80*port+32'h44)>>2] = 32'h000F_FFFF;
    end
  endfunction

  assign pready_o  = 1'b1;
  assign pslverr_o = 1'b0;

  initial begin
    if (!$value$plusargs("mock_fault=%d", fault_mode)) fault_mode = 0;
    read_beats = 0;
    b_count = 0;
    reset_regs();
    prdata_o = '0;
    forever begin
      @(posedge pclk_i or negedge presetn_i);
      if (!presetn_i) reset_regs();
      else if (psel_i && penable_i && pwrite_i) regs[paddr_i[11:2]] <= pwdata_i;
      else if (psel_i && !penable_i && !pwrite_i) begin
        prdata_o <= (paddr_i == 12'h004) ? {29'h0, regs[0][5], 2'b0} : regs[paddr_i[11:2]];
      end
    end
  end

  // MEMORY
  logic [AXI_DATA_W-1:0] memory[logic [BURST_ADDR_W-1:0]];

  // LAST WRITE PER BLOCK
  // Fault 5 tears a write beat only when the last write to its block came
  // from another port and its B has not been taken, so the two writes overlap
  // in time and each byte on its own is still an allowed value.
  longint unsigned burst_serial = 0;
  int last_port[logic [BURST_ADDR_W-1:0]];
  logic [AXI_STRB_W-1:0] last_strb[logic [BURST_ADDR_W-1:0]];
  logic [AXI_DATA_W-1:0] last_data[logic [BURST_ADDR_W-1:0]];
  longint unsigned last_burst[logic [BURST_ADDR_W-1:0]];
  bit b_open[longint unsigned];

  // PORTS
  for (genvar p = 0; p < 4; p++) begin : g_port
    typedef struct {
      logic [AXI_ID_W-1:0] id;
      logic [AXI_ADDR_W-1:0] addr;
      logic [AXI_LEN_W-1:0] len;
      logic [AXI_SIZE_W-1:0] size;
      logic [1:0] burst;
      longint unsigned serial;
    } burst_t;

    burst_t aw_queue[$];
    burst_t ar_queue[$];
    logic [1:0] b_queue_resp[$];
    logic [AXI_ID_W-1:0] b_queue_id[$];
    longint unsigned b_queue_serial[$];
    int w_beat;
    int r_beat;
    logic [1:0] w_resp;

    initial begin
      s_awready_o[p] = 1'b0;
      s_wready_o[p] = 1'b0;
      s_arready_o[p] = 1'b0;
      s_bvalid_o[p] = 1'b0;
      s_rvalid_o[p] = 1'b0;
      s_bid_o[p] = '0;
      s_bresp_o[p] = '0;
      s_rid_o[p] = '0;
      s_rdata_o[p] = '0;
      s_rresp_o[p] = '0;
      s_rlast_o[p] = 1'b0;
      w_beat = 0;
      r_beat = 0;
      w_resp = 2'b00;
      forever begin
        @(posedge aclk_i[p]);
        if (!aresetn_i[p]) begin
          aw_queue.delete();
          ar_queue.delete();
          b_queue_resp.delete();
          b_queue_id.delete();
          b_queue_serial.delete();
          w_beat = 0;
          r_beat = 0;
          s_awready_o[p] <= 1'b0;
          s_wready_o[p]  <= 1'b0;
          s_arready_o[p] <= 1'b0;
          s_bvalid_o[p]  <= 1'b0;
          s_rvalid_o[p]  <= 1'b0;
          continue;
        end

        // Handshakes of this edge
        if (s_awvalid_i[p] && s_awready_o[p]) begin
          aw_queue.push_back('{s_awid_i[p], s_awaddr_i[p], s_awlen_i[p], s_awsize_i[p],
                             s_awburst_i[p], burst_serial++});
        end
        if (s_wvalid_i[p] && s_wready_o[p]) begin
          logic [AXI_ADDR_W-1:0] addr;
          logic [AXI_STRB_W-1:0] strb;
          logic [AXI_DATA_W-1:0] value;
          logic [AXI_STRB_W-1:0] shared;
          int keep;
          addr = fy_tb_pkg::fy_beat_addr(aw_queue[0].addr, aw_queue[0].size, aw_queue[0].len,
                                         aw_queue[0].burst, w_beat);
          strb = s_wstrb_i[p] & fy_tb_pkg::fy_beat_lanes(addr, aw_queue[0].size);
          if (region_pass(p, addr, 1)) begin
            shared = '0;
            keep   = -1;
            if (fault_mode == 5 && last_port.exists(
                    addr[31:5]
                ) && last_port[addr[31:5]] != p && b_open.exists(
                    last_burst[addr[31:5]]
                )) begin
              shared = strb & last_strb[addr[31:5]];
            end
            if ($countones(shared) >= 2) begin
              for (int k = AXI_STRB_W - 1; k >= 0; k--) if (shared[k]) keep = k;
            end
            // The kept byte comes from the other write itself, not from memory,
            // so a second tear never shows a third write's byte.
            value = memory.exists(addr[31:5]) ? memory[addr[31:5]] : '0;
            for (int k = 0; k < 32; k++) if (strb[k]) value[k*8+:8] = s_wdata_i[p][k*8+:8];
            if (keep >= 0) value[keep*8+:8] = last_data[addr[31:5]][keep*8+:8];
            memory[addr[31:5]] = value;
            last_port[addr[31:5]] = p;
            last_strb[addr[31:5]] = strb;
            last_data[addr[31:5]] = s_wdata_i[p];
            last_burst[addr[31:5]] = aw_queue[0].serial;
            b_open[aw_queue[0].serial] = 1'b1;
          end else begin
            w_resp = 2'b10;
          end
          w_beat++;
          if (w_beat == int'(aw_queue[0].len) + 1) begin
            b_count++;
            if (!(fault_mode == 2 && b_count == 3)) begin
              b_queue_id.push_back(aw_queue[0].id);
              b_queue_resp.push_back(w_resp);
              b_queue_serial.push_back(aw_queue[0].serial);
            end
            void'(aw_queue.pop_front());
            w_beat = 0;
            w_resp = 2'b00;
          end
        end
        if (s_bvalid_o[p] && s_bready_i[p]) begin
          void'(b_queue_id.pop_front());
          void'(b_queue_resp.pop_front());
          b_open.delete(b_queue_serial.pop_front());
        end
        if (s_arvalid_i[p] && s_arready_o[p]) begin
          ar_queue.push_back('{s_arid_i[p], s_araddr_i[p], s_arlen_i[p], s_arsize_i[p],
                             s_arburst_i[p], 0});
        end
        if (s_rvalid_o[p] && s_rready_i[p]) begin
          r_beat++;
          if (r_beat == int'(ar_queue[0].len) + 1) begin
            void'(ar_queue.pop_front());
            r_beat = 0;
          end
        end

        // Next cycle
        s_awready_o[p] <= regs[0][0] && aw_queue.size() < 4 && ($urandom % 4 != 0);
        s_wready_o[p]  <= aw_queue.size() > 0 && ($urandom % 4 != 0);
        s_arready_o[p] <= regs[0][0] && ar_queue.size() < 4 && ($urandom % 4 != 0);
        s_bvalid_o[p]  <= b_queue_id.size() > 0;
        s_bid_o[p]     <= (b_queue_id.size() > 0) ? b_queue_id[0] : '0;
        s_bresp_o[p]   <= (b_queue_resp.size() > 0) ? b_queue_resp[0] : '0;
        if (ar_queue.size() > 0) begin
          logic [AXI_ADDR_W-1:0] addr;
          logic [AXI_DATA_W-1:0] value;
          bit pass;
          addr = fy_tb_pkg::fy_beat_addr(ar_queue[0].addr, ar_queue[0].size, ar_queue[0].len,
                                         ar_queue[0].burst, r_beat);
          pass = region_pass(p, addr, 0) || fault_mode == 3;
          value = (pass && memory.exists(addr[31:5])) ? memory[addr[31:5]] : '0;
          if (!s_rvalid_o[p] || s_rready_i[p]) begin
            read_beats++;
            if (fault_mode == 1 && read_beats == 5) value[0] = ~value[0];
          end
          s_rvalid_o[p] <= 1'b1;
          s_rid_o[p]    <= ar_queue[0].id;
          s_rdata_o[p]  <= value;
          s_rresp_o[p]  <= pass ? 2'b00 : 2'b10;
          s_rlast_o[p]  <= (r_beat == int'(ar_queue[0].len)) && fault_mode != 4;
        end else begin
          s_rvalid_o[p] <= 1'b0;
        end
      end
    end
  end

endmodule
