// Equivalence miter for mutant m40 of the stage-one pick against the design.
module fy_formal_m40
  import fy_pkg::*;
  import fy_sched_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input queue_entry_t [DEPTH-1:0]            entry_i,
    input logic         [DEPTH-1:0][DEPTH-1:0] older_i,
    input logic         [DEPTH-1:0]            owner_i,
    input logic                                dir_write_i,
    input logic                                drain_i,
    input logic                                turn_i,
    input logic                                join_i
);

  // DESIGN AND MUTANT
  sched_cand_t    [NUM_BANKS-1:0]            design_cand;
  logic           [    DEPTH-1:0]            design_first;
  logic           [    DEPTH-1:0]            design_second;
  logic           [    DEPTH-1:0]            design_second_urgent;
  logic           [   PORT_W-1:0][DEPTH-1:0] design_second_port;
  logic           [    DEPTH-1:0]            design_miss;
  logic                                      design_hit_write;
  sched_dir_sum_t                            design_dir_sum;

  sched_cand_t    [NUM_BANKS-1:0]            mutant_cand;
  logic           [    DEPTH-1:0]            mutant_first;
  logic           [    DEPTH-1:0]            mutant_second;
  logic           [    DEPTH-1:0]            mutant_second_urgent;
  logic           [   PORT_W-1:0][DEPTH-1:0] mutant_second_port;
  logic           [    DEPTH-1:0]            mutant_miss;
  logic                                      mutant_hit_write;
  sched_dir_sum_t                            mutant_dir_sum;

  fy_sched_stage1 #(
      .DEPTH(DEPTH)
  ) u_design (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_i        (entry_i),
      .older_i        (older_i),
      .owner_i        (owner_i),
      .dir_write_i    (dir_write_i),
      .drain_i        (drain_i),
      .turn_i         (turn_i),
      .join_i         (join_i),
      .cand_o         (design_cand),
      .first_o        (design_first),
      .second_o       (design_second),
      .second_urgent_o(design_second_urgent),
      .second_port_o  (design_second_port),
      .miss_o         (design_miss),
      .hit_write_o    (design_hit_write),
      .dir_sum_o      (design_dir_sum)
  );

  // Written into the proof folder from the table row when the proof starts.
  fy_sched_stage1_m40 #(
      .DEPTH(DEPTH)
  ) u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_i        (entry_i),
      .older_i        (older_i),
      .owner_i        (owner_i),
      .dir_write_i    (dir_write_i),
      .drain_i        (drain_i),
      .turn_i         (turn_i),
      .join_i         (join_i),
      .cand_o         (mutant_cand),
      .first_o        (mutant_first),
      .second_o       (mutant_second),
      .second_urgent_o(mutant_second_urgent),
      .second_port_o  (mutant_second_port),
      .miss_o         (mutant_miss),
      .hit_write_o    (mutant_hit_write),
      .dir_sum_o      (mutant_dir_sum)
  );

  // INPUT CONSTRAINTS
  // The solver picks the register contents of the first cycle, so the proof
  // starts in reset as the design does. The age contract is a_age_irreflexive
  // of fy_sched_stage1, which is held only out of reset.
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (entry_i[i].valid) begin
          assume (!older_i[i][i]);
        end
      end
    end
  end

  // EQUAL OUTPUTS
  always_comb begin
    a_cand_equal : assert (design_cand == mutant_cand);
    a_first_equal : assert (design_first == mutant_first);
    a_second_equal : assert (design_second == mutant_second);
    a_second_urgent_equal : assert (design_second_urgent == mutant_second_urgent);
    a_second_port_equal : assert (design_second_port == mutant_second_port);
    a_miss_equal : assert (design_miss == mutant_miss);
    a_hit_write_equal : assert (design_hit_write == mutant_hit_write);
    a_dir_sum_equal : assert (design_dir_sum == mutant_dir_sum);
  end

endmodule
