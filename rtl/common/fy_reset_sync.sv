// Reset synchronizer with asynchronous assertion and synchronous release.
module fy_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "fy_assert.svh"

  // PARAMETER CHECK
  if (STAGES < 2) begin : g_stages_check
    $error("fy_reset_sync: STAGES must be at least 2");
  end

  // RELEASE CHAIN
  // The last stage is a register of its own, so that no earlier stage drives
  // resets.
  logic [STAGES-2:0] chain_q;
  logic [STAGES-2:0] chain_d;
  logic              out_q;

  always_comb begin
    chain_d[0] = 1'b1;
    for (int unsigned i = 1; i < STAGES - 1; i++) begin
      chain_d[i] = chain_q[i-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
      out_q   <= 1'b0;
    end else begin
      chain_q <= chain_d;
      out_q   <= chain_q[STAGES-2];
    end
  end

  // Simulation gates the output with the input, because a clear held low from
  // time zero gives the stages no falling edge, and a last stage started from
  // a random value would read released until its first clock edge. In silicon
  // the clear acts on its level, so synthesis takes the register alone and the
  // reset tree starts at a flop with no logic on its path.
`ifdef SYNTHESIS
  assign rst_no = out_q;
`else
  assign rst_no = out_q && rst_ni;
`endif

  // ASSERTIONS
  `FY_ASSERT_KNOWN(a_out_known, rst_no, clk_i, rst_ni)
  `FY_ASSERT(a_release_after_stages, $fell(rst_no) |-> !rst_no [* STAGES], clk_i, 1'b1)

endmodule
