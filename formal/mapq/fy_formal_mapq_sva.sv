// Concurrent form of the queue conservation properties, bound into the formal harness.
module fy_formal_mapq_sva
  import fy_pkg::*;
#(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned KEPT_W = 35
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         adm_valid_i,
    input logic                         hold_i,
    input logic [DEPTH-1:0]             valid,
    input logic [DEPTH-1:0]             issued,
    input logic [DEPTH-1:0]             leave,
    input logic [DEPTH-1:0]             col_hit,
    input logic [DEPTH-1:0]             done_hit,
    input logic [DEPTH-1:0]             rearm_hit,
    input logic [DEPTH-1:0]             write,
    input logic [DEPTH-1:0][KEPT_W-1:0] kept,
    input logic [DEPTH-1:0]             rose,
    input logic [DEPTH-1:0]             rose_match,
    input logic [DEPTH-1:0][ DEPTH-1:0] older,
    input logic [DEPTH-1:0][ DEPTH-1:0] dep
);

  `include "fy_assert.svh"

  // ADMISSION
  `FY_ASSERT(a_admit_one_entry, adm_valid_i |=> $onehot(rose) && (rose == rose_match), clk_i,
             rst_ni)
  `FY_ASSERT(a_no_entry_from_nothing, !adm_valid_i |=> rose == '0, clk_i, rst_ni)

  // ENTRIES
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    `FY_ASSERT(a_entry_kept, valid[i] && !leave[i] |=> valid[i] && (kept[i] == $past(kept[i])),
               clk_i, rst_ni)
    `FY_ASSERT(a_issued_by_events,
               valid[i] && !leave[i] |=> issued[i] == $past(
                   (col_hit[i] && !write[i]) || (issued[i] && !rearm_hit[i])
               ),
               clk_i, rst_ni)
    `FY_ASSERT(a_entry_leaves, valid[i] && leave[i] |=> !valid[i], clk_i, rst_ni)
    `FY_ASSERT(a_hold_only_reads_leave,
               hold_i && valid[i] && !(done_hit[i] && !write[i]) |=> valid[i], clk_i, rst_ni)

    for (genvar j = 0; j < DEPTH; j++) begin : g_pair
      `FY_ASSERT(
          a_age_kept,
          valid[i] && valid[j] && !leave[i] && !leave[j] |=> older[i][j] == $past(older[i][j]),
          clk_i, rst_ni)
      `FY_ASSERT(a_dep_clear_on_leave, dep[i][j] && !leave[j] |=> dep[i][j], clk_i, rst_ni)
      `FY_ASSERT(a_dep_set_on_admit, !dep[i][j] ##1 dep[i][j] |-> rose[i], clk_i, rst_ni)
    end
  end

endmodule

bind fy_formal_mapq fy_formal_mapq_sva #(
    .DEPTH (DEPTH),
    .KEPT_W($bits(kept_t))
) u_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .adm_valid_i(adm_valid_i),
    .hold_i     (hold_i),
    .valid      (valid),
    .issued     (issued),
    .leave      (leave),
    .col_hit    (col_hit),
    .done_hit   (done_hit),
    .rearm_hit  (rearm_hit),
    .write      (write),
    .kept       (kept),
    .rose       (rose),
    .rose_match (rose_match),
    .older      (older),
    .dep        (dep)
);
