// Multi-flop level synchronizer for signals entering the clk_i domain.
module fy_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  `include "fy_assert.svh"

  // PARAMETER CHECK
  if (STAGES < 2) begin : g_stages_check
    $error("fy_sync: STAGES must be at least 2");
  end

  // SYNCHRONIZER CHAIN
  logic [STAGES-1:0][WIDTH-1:0] stage_q;
  logic [STAGES-1:0][WIDTH-1:0] stage_d;

  always_comb begin
    stage_d[0] = d_i;
    for (int unsigned i = 1; i < STAGES; i++) begin
      stage_d[i] = stage_q[i-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '{default: RESET_VALUE};
    end else begin
      stage_q <= stage_d;
    end
  end

  assign q_o = stage_q[STAGES-1];

  // ASSERTIONS
  `FY_ASSERT_KNOWN(a_q_known, q_o, clk_i, rst_ni)

endmodule
