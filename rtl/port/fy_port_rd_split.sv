// Read splitter: one ROB slot and at most one channel request per beat.
module fy_port_rd_split
  import fy_pkg::*;
  import fy_port_pkg::*;
#(
    parameter bit USE_ARUSER = 1'b0,
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_READS = fy_pkg::MAX_READS,
    parameter int unsigned ROB_BANK_SLOTS = fy_pkg::ROB_BANK_SLOTS,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned TagWidth = $clog2(MAX_READS),
    localparam int unsigned SlotWidth = $clog2(ROB_BANK_SLOTS)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Only the regions and the deadline are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  port_cfg_t                                   cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // AR FROM THE FRONT
    input  logic                                        ar_valid_i,
    output logic                                        ar_ready_o,
    input  logic      [    TagWidth-1:0]                ar_tag_i,
    input  axi_ar_t                                     ar_i,
    // ROB SLOT ALLOCATION
    output logic                                        alloc_valid_o,
    output logic                                        alloc_bank_o,
    output logic                                        alloc_denied_o,
    output logic                                        alloc_first_o,
    output logic                                        alloc_last_o,
    output logic      [    TagWidth-1:0]                alloc_tag_o,
    output logic      [    AXI_ID_W-1:0]                alloc_id_o,
    input  logic      [NUM_CHANNELS-1:0]                alloc_ready_i,
    input  logic      [NUM_CHANNELS-1:0][SlotWidth-1:0] alloc_slot_i,
    // READ REQUEST FIFOS
    output logic      [NUM_CHANNELS-1:0]                rq_push_o,
    output logic      [BURST_ADDR_W-1:0]                rq_baddr_o,
    output logic      [   SlotWidth-1:0]                rq_slot_o,
    output logic      [  DEADLINE_W-1:0]                rq_deadline_o,
    input  logic      [NUM_CHANNELS-1:0]                rq_full_i,
    output logic                                        busy_o
);

  `include "fy_assert.svh"

  // TRANSACTION FIELDS
  logic       [  TagWidth-1:0] tag_q;
  logic       [  AXI_ID_W-1:0] id_q;
  logic       [DEADLINE_W-1:0] user_q;
  logic                        cmd_ready;
  logic                        load;
  burst_cmd_t                  cmd;

  assign cmd.addr = ar_i.addr;
  assign cmd.len = ar_i.len;
  assign cmd.size = ar_i.size;
  assign cmd.burst = ar_i.burst;
  assign ar_ready_o = cmd_ready;
  assign load = ar_valid_i && cmd_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q  <= '0;
      id_q   <= '0;
      user_q <= '0;
    end else if (load) begin
      tag_q  <= ar_tag_i;
      id_q   <= ar_i.id;
      user_q <= ar_i.user;
    end
  end

  // BEATS
  logic                    beat_valid;
  logic                    beat_ready;
  logic [BURST_ADDR_W-1:0] beat_baddr;
  logic                    beat_first;
  logic                    beat_last;
  logic                    beat_pass;
  logic                    channel;

  fy_port_burst #(
      .WRITE(1'b0)
  ) u_burst (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .region_i    (cfg_i.region),
      .cmd_valid_i (ar_valid_i),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_baddr_o(beat_baddr),
      /* verilator lint_off PINCONNECTEMPTY */
      // Reads return the whole block, so the lanes are not needed.
      .beat_lanes_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .beat_first_o(beat_first),
      .beat_last_o (beat_last),
      .beat_pass_o (beat_pass)
  );

  assign channel = addr_channel(beat_baddr);

  // A failed beat takes a slot but no channel request, so its SLVERR comes
  // back in order with the rest of the burst.
  assign beat_ready = beat_valid && alloc_ready_i[channel] && (!beat_pass || !rq_full_i[channel]);

  assign alloc_valid_o = beat_ready;
  assign alloc_bank_o = channel;
  assign alloc_denied_o = !beat_pass;
  assign alloc_first_o = beat_first;
  assign alloc_last_o = beat_last;
  assign alloc_tag_o = tag_q;
  assign alloc_id_o = id_q;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_push
    assign rq_push_o[c] = beat_ready && beat_pass && (channel == 1'(c));
  end

  assign rq_baddr_o    = beat_baddr;
  assign rq_slot_o     = alloc_slot_i[channel];
  assign rq_deadline_o = USE_ARUSER ? user_q : cfg_i.deadline;
  assign busy_o        = beat_valid;

  // ASSERTIONS
  `FY_ASSERT(a_push_onehot, $onehot0(rq_push_o), clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_alloc_known, alloc_valid_o, clk_i, rst_ni)

endmodule
