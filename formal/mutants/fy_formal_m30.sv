// Equivalence miter for mutant m30 of the stage-two pick against the design.
module fy_formal_m30
  import fy_pkg::*;
  import fy_sched_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input port_cfg_t    [MAX_PORTS-1:0]              port_cfg_i,
    input sched_cand_t  [NUM_BANKS-1:0]              cand_i,
    input logic         [    DEPTH-1:0]              first_i,
    input logic         [    DEPTH-1:0]              second_i,
    input logic         [    DEPTH-1:0]              second_urgent_i,
    input logic         [   PORT_W-1:0][DEPTH-1:0]   second_port_i,
    input logic         [    DEPTH-1:0]              miss_i,
    input logic                                      hit_write_i,
    input queue_entry_t [    DEPTH-1:0]              entry_i,
    input logic         [NUM_BANKS-1:0]              owned_i,
    input sched_bank_t  [NUM_BANKS-1:0]              bank_i,
    input sched_ready_t                              ready_i,
    input sched_power_e                              power_i,
    input logic                                      dir_write_i,
    input logic                                      hold_i,
    input logic                                      ref_pending_i,
    input logic                                      ref_urgent_i,
    input logic                                      ref_pullin_i,
    input logic         [   BANK_W-1:0]              ref_bank_i,
    input logic                                      ref_all_i,
    input logic                                      ref_allow_i,
    input logic                                      inj_valid_i,
    input phy_cmd_e                                  inj_cmd_i
);

  // DESIGN AND MUTANT
  typedef struct packed {
    logic                   ref_done;
    logic                   refab_done;
    logic                   inj_ready;
    logic                   banks_idle;
    sched_col_issue_t       col;
    logic [DEPTH-1:0]       col_entry;
    logic [QUEUE_IDX_W-1:0] col_idx;
    logic [COL_W-1:0]       col_col;
    sched_row_issue_t       row;
    logic [NUM_BANKS-1:0]   row_bank_oh;
  } pick_out_t;

  pick_out_t design_out;
  pick_out_t mutant_out;

  fy_sched_pick #(
      .DEPTH(DEPTH)
  ) u_design (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .port_cfg_i     (port_cfg_i),
      .cand_i         (cand_i),
      .first_i        (first_i),
      .second_i       (second_i),
      .second_urgent_i(second_urgent_i),
      .second_port_i  (second_port_i),
      .miss_i         (miss_i),
      .hit_write_i    (hit_write_i),
      .entry_i        (entry_i),
      .owned_i        (owned_i),
      .bank_i         (bank_i),
      .ready_i        (ready_i),
      .power_i        (power_i),
      .dir_write_i    (dir_write_i),
      .hold_i         (hold_i),
      .ref_pending_i  (ref_pending_i),
      .ref_urgent_i   (ref_urgent_i),
      .ref_pullin_i   (ref_pullin_i),
      .ref_bank_i     (ref_bank_i),
      .ref_all_i      (ref_all_i),
      .ref_allow_i    (ref_allow_i),
      .ref_done_o     (design_out.ref_done),
      .refab_done_o   (design_out.refab_done),
      .inj_valid_i    (inj_valid_i),
      .inj_cmd_i      (inj_cmd_i),
      .inj_ready_o    (design_out.inj_ready),
      .banks_idle_o   (design_out.banks_idle),
      .col_o          (design_out.col),
      .col_entry_o    (design_out.col_entry),
      .col_idx_o      (design_out.col_idx),
      .col_col_o      (design_out.col_col),
      .row_o          (design_out.row),
      .row_bank_oh_o  (design_out.row_bank_oh)
  );

  // Written into the proof folder from the table row when the proof starts.
  fy_sched_pick_m30 #(
      .DEPTH(DEPTH)
  ) u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .port_cfg_i     (port_cfg_i),
      .cand_i         (cand_i),
      .first_i        (first_i),
      .second_i       (second_i),
      .second_urgent_i(second_urgent_i),
      .second_port_i  (second_port_i),
      .miss_i         (miss_i),
      .hit_write_i    (hit_write_i),
      .entry_i        (entry_i),
      .owned_i        (owned_i),
      .bank_i         (bank_i),
      .ready_i        (ready_i),
      .power_i        (power_i),
      .dir_write_i    (dir_write_i),
      .hold_i         (hold_i),
      .ref_pending_i  (ref_pending_i),
      .ref_urgent_i   (ref_urgent_i),
      .ref_pullin_i   (ref_pullin_i),
      .ref_bank_i     (ref_bank_i),
      .ref_all_i      (ref_all_i),
      .ref_allow_i    (ref_allow_i),
      .ref_done_o     (mutant_out.ref_done),
      .refab_done_o   (mutant_out.refab_done),
      .inj_valid_i    (inj_valid_i),
      .inj_cmd_i      (inj_cmd_i),
      .inj_ready_o    (mutant_out.inj_ready),
      .banks_idle_o   (mutant_out.banks_idle),
      .col_o          (mutant_out.col),
      .col_entry_o    (mutant_out.col_entry),
      .col_idx_o      (mutant_out.col_idx),
      .col_col_o      (mutant_out.col_col),
      .row_o          (mutant_out.row),
      .row_bank_oh_o  (mutant_out.row_bank_oh)
  );

  // INPUT CONSTRAINTS
  // The proof starts in reset. The refresh contract is that of fy_sched,
  // whose refresh request registers reset to zero: the requests are low in
  // reset and in the first cycle after it.
  logic init_q = 1'b1;
  logic reset_seen_q = 1'b1;

  always @(posedge clk_i) begin
    init_q       <= 1'b0;
    reset_seen_q <= !rst_ni;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (!rst_ni || reset_seen_q) begin
      assume (!ref_pending_i && !ref_pullin_i && !ref_all_i);
    end
  end

  // EQUAL OUTPUTS AND STATE
  // The state of both copies is compared too, so that the proof closes by
  // induction over one cycle. Only ref_mask_q may differ, in reset and in
  // the first cycle after it, where the refresh requests are low.
  always_comb begin
    a_outputs_equal : assert (design_out == mutant_out);
    a_last_col_equal : assert (u_design.last_col_entry_q == u_mutant.last_col_entry_q &&
                               u_design.last_col_peers_q == u_mutant.last_col_peers_q &&
                               u_design.last_col_bank_q == u_mutant.last_col_bank_q);
    a_rr_equal : assert (u_design.row_busy_q == u_mutant.row_busy_q &&
                         u_design.col_from_q == u_mutant.col_from_q &&
                         u_design.row_from_q == u_mutant.row_from_q);
    a_idle_equal : assert (u_design.banks_idle_q == u_mutant.banks_idle_q);
    a_cap_equal : assert (u_design.hit_cap_q == u_mutant.hit_cap_q);
    if (rst_ni && !reset_seen_q) begin
      a_mask_equal : assert (u_design.ref_mask_q == u_mutant.ref_mask_q);
    end
  end

endmodule
