// AXI4 port of the testbench, one per controller port.
interface fy_axi_if
  import fy_pkg::*;
(
    input logic aclk
);

  logic                             aresetn;

  // WRITE ADDRESS
  logic                             awvalid;
  logic                             awready;
  logic            [  AXI_ID_W-1:0] awid;
  logic            [AXI_ADDR_W-1:0] awaddr;
  logic            [ AXI_LEN_W-1:0] awlen;
  logic            [AXI_SIZE_W-1:0] awsize;
  logic            [           1:0] awburst;

  // WRITE DATA
  logic                             wvalid;
  logic                             wready;
  logic            [AXI_DATA_W-1:0] wdata;
  logic            [AXI_STRB_W-1:0] wstrb;
  logic                             wlast;

  // WRITE RESPONSE
  logic                             bvalid;
  logic                             bready;
  logic            [  AXI_ID_W-1:0] bid;
  logic            [           1:0] bresp;

  // READ ADDRESS
  logic                             arvalid;
  logic                             arready;
  logic            [  AXI_ID_W-1:0] arid;
  logic            [AXI_ADDR_W-1:0] araddr;
  logic            [ AXI_LEN_W-1:0] arlen;
  logic            [AXI_SIZE_W-1:0] arsize;
  logic            [           1:0] arburst;
  logic            [AXI_USER_W-1:0] aruser;

  // READ DATA
  logic                             rvalid;
  logic                             rready;
  logic            [  AXI_ID_W-1:0] rid;
  logic            [AXI_DATA_W-1:0] rdata;
  logic            [           1:0] rresp;
  logic                             rlast;

  // HANDSHAKES SEEN AT THE LAST EDGE
  // The agent runs on the falling edge and reads these copies, so it never
  // races the design at the rising edge.
  logic                             aresetn_q;  // reset was high at the last edge
  logic                             aw_fire;
  logic                             w_fire;
  logic                             b_fire;
  logic                             ar_fire;
  logic                             r_fire;
  logic            [  AXI_ID_W-1:0] b_id_q;
  logic            [           1:0] b_resp_q;
  logic            [  AXI_ID_W-1:0] r_id_q;
  logic            [AXI_DATA_W-1:0] r_data_q;
  logic            [           1:0] r_resp_q;
  logic                             r_last_q;
  time                              edge_time_q;
  int unsigned                      ready_in_reset;  // slave READY or VALID seen while aresetn low
  longint unsigned                  cycles;

  always @(posedge aclk) begin
    aresetn_q   <= aresetn;
    aw_fire     <= aresetn && awvalid && awready;
    w_fire      <= aresetn && wvalid && wready;
    b_fire      <= aresetn && bvalid && bready;
    ar_fire     <= aresetn && arvalid && arready;
    r_fire      <= aresetn && rvalid && rready;
    b_id_q      <= bid;
    b_resp_q    <= bresp;
    r_id_q      <= rid;
    r_data_q    <= rdata;
    r_resp_q    <= rresp;
    r_last_q    <= rlast;
    edge_time_q <= $time;
    cycles      <= cycles + 1;
    // The first edge of the run is skipped, because it is where the port flops
    // take a reset that started low and so had no falling edge.
    if (cycles != 0 && aresetn === 1'b0 && (awready !== 1'b0 || wready !== 1'b0 ||
                                            arready !== 1'b0 || bvalid !== 1'b0 ||
                                            rvalid !== 1'b0)) begin
      ready_in_reset <= ready_in_reset + 1;
    end
  end

  initial begin
    ready_in_reset = 0;
    cycles = 0;
  end

endinterface
