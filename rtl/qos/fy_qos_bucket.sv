// Token bucket of one port, charged by the grants of both channels.
module fy_qos_bucket #(
    parameter int unsigned RATE_W  = 16,  // 8.8 fixed point
    parameter int unsigned BURST_W = 16
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [ RATE_W-1:0] rate_i,
    input  logic [BURST_W-1:0] burst_i,
    input  logic [        1:0] cost_i,      // grants this cycle, 0 to 2
    output logic               in_budget_o
);

  `include "fy_assert.svh"

  // LEVEL FORMAT
  // The level is signed and in 1/256 tokens. It may fall to minus two tokens,
  // which is the cost of a double grant taken with a level just under one.
  localparam int unsigned FracW = 8;
  localparam int unsigned LevelW = BURST_W + FracW + 2;
  localparam int unsigned NumCosts = 3;
  localparam logic signed [LevelW-1:0] OneToken = LevelW'(1 << FracW);
  localparam logic signed [LevelW-1:0] Floor = -(LevelW'(2 << FracW));

  typedef logic signed [LevelW-1:0] level_t;

  // REGISTERED CONFIGURATION
  // Everything that depends only on rate and burst is computed one cycle
  // ahead, so the update below needs one adder and comparators beside it.
  level_t [NumCosts-1:0] step_q;  // rate minus cost
  level_t [NumCosts-1:0] step_d;
  level_t [NumCosts-1:0] cap_limit_q;  // above this the sum clamps to the cap
  level_t [NumCosts-1:0] cap_limit_d;
  level_t [NumCosts-1:0] floor_limit_q;  // below this the sum clamps to the floor
  level_t [NumCosts-1:0] floor_limit_d;
  level_t [NumCosts-1:0] budget_limit_q;  // at or above this a token remains
  level_t [NumCosts-1:0] budget_limit_d;
  level_t                cap_q;
  level_t                cap_d;
  logic                  burst_nonzero_q;
  logic                  burst_nonzero_d;
  level_t                rate_ext;

  assign rate_ext = level_t'(rate_i);
  assign cap_d = level_t'({burst_i, FracW'(0)});
  assign burst_nonzero_d = burst_i != '0;

  always_comb begin
    for (int k = 0; k < NumCosts; k++) begin
      step_d[k] = rate_ext - level_t'(k << FracW);
      cap_limit_d[k] = cap_d - rate_ext + level_t'(k << FracW);
      floor_limit_d[k] = Floor - rate_ext + level_t'(k << FracW);
      budget_limit_d[k] = OneToken - rate_ext + level_t'(k << FracW);
    end
  end

  // Reset values are those of a zero rate and a zero burst.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumCosts; k++) begin
        step_q[k] <= -level_t'(k << FracW);
        cap_limit_q[k] <= level_t'(k << FracW);
        floor_limit_q[k] <= Floor + level_t'(k << FracW);
        budget_limit_q[k] <= OneToken + level_t'(k << FracW);
      end
      cap_q           <= '0;
      burst_nonzero_q <= 1'b0;
    end else begin
      step_q          <= step_d;
      cap_limit_q     <= cap_limit_d;
      floor_limit_q   <= floor_limit_d;
      budget_limit_q  <= budget_limit_d;
      cap_q           <= cap_d;
      burst_nonzero_q <= burst_nonzero_d;
    end
  end

  // CANDIDATE LEVELS
  level_t                level_q;
  level_t                level_d;
  logic                  in_budget_q;
  logic                  in_budget_d;
  level_t [NumCosts-1:0] next_level;
  logic   [NumCosts-1:0] next_in_budget;

  always_comb begin
    for (int k = 0; k < NumCosts; k++) begin
      if (level_q > cap_limit_q[k]) begin
        next_level[k]     = cap_q;
        next_in_budget[k] = burst_nonzero_q;
      end else if (level_q < floor_limit_q[k]) begin
        next_level[k]     = Floor;
        next_in_budget[k] = 1'b0;
      end else begin
        next_level[k]     = level_q + step_q[k];
        next_in_budget[k] = level_q >= budget_limit_q[k];
      end
    end
  end

  // COST SELECT
  always_comb begin
    level_d     = next_level[0];
    in_budget_d = next_in_budget[0];
    if (cost_i == 2'd1) begin
      level_d     = next_level[1];
      in_budget_d = next_in_budget[1];
    end else if (cost_i == 2'd2) begin
      level_d     = next_level[2];
      in_budget_d = next_in_budget[2];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q     <= '0;
      in_budget_q <= 1'b0;
    end else begin
      level_q     <= level_d;
      in_budget_q <= in_budget_d;
    end
  end

  assign in_budget_o = in_budget_q;

  // ASSERTIONS
  `FY_ASSERT(a_cost_range, cost_i != 2'd3, clk_i, rst_ni)
  `FY_ASSERT(a_level_floor, level_q >= Floor, clk_i, rst_ni)
  `FY_ASSERT(a_in_budget_matches_level, in_budget_q == (level_q >= OneToken), clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_in_budget_known, in_budget_q, clk_i, rst_ni)

endmodule
