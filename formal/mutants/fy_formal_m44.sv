// Equivalence miter for mutant m44 of the token bucket against the design.
module fy_formal_m44 (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [15:0] rate_i,
    input logic [15:0] burst_i,
    input logic [ 1:0] cost_i
);

  // DESIGN AND MUTANT
  logic design_in_budget;
  logic mutant_in_budget;

  fy_qos_bucket u_design (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rate_i     (rate_i),
      .burst_i    (burst_i),
      .cost_i     (cost_i),
      .in_budget_o(design_in_budget)
  );

  // Written into the proof folder from the table row when the proof starts.
  fy_qos_bucket_m44 u_mutant (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rate_i     (rate_i),
      .burst_i    (burst_i),
      .cost_i     (cost_i),
      .in_budget_o(mutant_in_budget)
  );

  // INPUT CONSTRAINTS
  // The solver picks the register contents of the first cycle, so the proof
  // starts in reset as the design does. Rate, burst and cost are left free.
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // EQUAL OUTPUTS AND STATE
  // The state of both copies is compared too, so that the proof closes by
  // induction over one cycle.
  always_comb begin
    a_in_budget_equal : assert (design_in_budget == mutant_in_budget);
    a_level_equal : assert (u_design.level_q == u_mutant.level_q &&
                            u_design.in_budget_q == u_mutant.in_budget_q);
    a_limits_equal : assert (u_design.step_q == u_mutant.step_q &&
                             u_design.cap_limit_q == u_mutant.cap_limit_q &&
                             u_design.floor_limit_q == u_mutant.floor_limit_q &&
                             u_design.budget_limit_q == u_mutant.budget_limit_q);
    a_cap_equal : assert (u_design.cap_q == u_mutant.cap_q &&
                          u_design.burst_nonzero_q == u_mutant.burst_nonzero_q);
  end

endmodule
