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
  logic                         late;  // first stage keeps its old value

  always_comb begin
    stage_d[0] = late ? stage_q[0] : d_i;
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

  // METASTABILITY MODEL
  // With FY_SYNC_RANDOM_DELAY defined, a testbench can set random_delay in
  // chosen instances so that a changed input resolves one cycle late at
  // random, as a metastable first stage can, but never twice in a row. The
  // whole word is held, so the output is always a value the input had.
  // always_late makes every change resolve one cycle late, for directed cases.
`ifdef FY_SYNC_RANDOM_DELAY
  logic random_delay = 1'b0;
  logic always_late = 1'b0;
  logic coin_q;
  logic late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coin_q <= 1'b0;
      late_q <= 1'b0;
    end else begin
      coin_q <= 1'($urandom);
      late_q <= late;
    end
  end

  assign late = (always_late || (random_delay && coin_q)) && !late_q && (d_i != stage_q[0]);
`else
  assign late = 1'b0;
`endif

  // ASSERTIONS
  `FY_ASSERT_KNOWN(a_q_known, q_o, clk_i, rst_ni)

endmodule
