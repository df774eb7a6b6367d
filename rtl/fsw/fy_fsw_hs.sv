// Four-phase request master with a synchronized acknowledge.
module fy_fsw_hs #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             raise_i,    // request rises next cycle
    input  logic             lower_i,    // request falls next cycle
    input  logic [WIDTH-1:0] ack_i,      // asynchronous
    output logic [WIDTH-1:0] req_o,
    output logic             acked_o,    // every acknowledge high
    output logic             released_o  // every acknowledge low
);

  `include "fy_assert.svh"

  logic [WIDTH-1:0] ack_sync;
  logic             req_q;

  fy_sync #(
      .WIDTH(WIDTH)
  ) u_ack_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ack_i),
      .q_o   (ack_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
    end else if (raise_i) begin
      req_q <= 1'b1;
    end else if (lower_i) begin
      req_q <= 1'b0;
    end
  end

  assign req_o      = {WIDTH{req_q}};
  assign acked_o    = &ack_sync;
  assign released_o = ~|ack_sync;

  // ASSERTIONS
  `FY_ASSERT(a_raise_released, raise_i |-> released_o && !req_q, clk_i, rst_ni)
  `FY_ASSERT(a_lower_acked, lower_i |-> acked_o && req_q, clk_i, rst_ni)
  `FY_ASSERT(a_not_both, !(raise_i && lower_i), clk_i, rst_ni)

endmodule
