// Write splitter: pairs each beat address with its W data and lanes.
module fy_port_wr_split
  import fy_pkg::*;
  import fy_port_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // Only the regions and the deadline are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  port_cfg_t  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // AW AND W FROM THE FRONT
    input  logic       aw_valid_i,
    output logic       aw_ready_o,
    input  axi_aw_t    aw_i,
    input  logic       w_valid_i,
    output logic       w_ready_o,
    input  port_w_t    w_i,
    // WRITE REQUESTS IN AW ORDER
    output logic       push_o,
    output write_req_t req_o,
    input  logic       full_i,
    output logic       busy_o
);

  `include "fy_assert.svh"

  // TRANSACTION FIELDS
  logic       [AXI_ID_W-1:0] id_q;
  logic                      err_q;
  logic                      cmd_ready;
  logic                      load;
  burst_cmd_t                cmd;

  assign cmd.addr   = aw_i.addr;
  assign cmd.len    = aw_i.len;
  assign cmd.size   = aw_i.size;
  assign cmd.burst  = aw_i.burst;
  assign aw_ready_o = cmd_ready;
  assign load       = aw_valid_i && cmd_ready;

  // BEATS
  logic                    beat_valid;
  logic                    beat_ready;
  logic [BURST_ADDR_W-1:0] beat_baddr;
  logic [  AXI_STRB_W-1:0] beat_lanes;
  logic                    beat_last;
  logic                    beat_pass;

  fy_port_burst #(
      .WRITE(1'b1)
  ) u_burst (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .region_i    (cfg_i.region),
      .cmd_valid_i (aw_valid_i),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_baddr_o(beat_baddr),
      .beat_lanes_o(beat_lanes),
      /* verilator lint_off PINCONNECTEMPTY */
      // Write beats need no link to the previous beat.
      .beat_first_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .beat_last_o (beat_last),
      .beat_pass_o (beat_pass)
  );

  assign beat_ready = beat_valid && w_valid_i && !full_i;
  assign w_ready_o  = beat_ready;
  assign push_o     = beat_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_q  <= '0;
      err_q <= 1'b0;
    end else begin
      if (load) begin
        id_q <= aw_i.id;
      end
      if (beat_ready) begin
        err_q <= !beat_last && (err_q || !beat_pass);
      end
    end
  end

  assign req_o.id       = id_q;
  assign req_o.last     = beat_last;
  assign req_o.err      = err_q || !beat_pass;
  assign req_o.drop     = !beat_pass;
  assign req_o.baddr    = beat_baddr;
  assign req_o.deadline = cfg_i.deadline;
  assign req_o.strb     = w_i.strb & beat_lanes;
  assign req_o.data     = w_i.data;
  assign busy_o         = beat_valid;

  // ASSERTIONS
  `FY_ASSERT(a_w_only_in_burst, w_ready_o |-> beat_valid, clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_push_known, push_o, clk_i, rst_ni)

endmodule
