// Queue entry allocation and admission space for one channel.
module fy_mapq_alloc
  import fy_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH,
    parameter int unsigned RT_PORT = MAX_PORTS,
    parameter int unsigned OVER_MARGIN = DEPTH / 4,  // entries kept free of over-budget admissions
    localparam int unsigned IdxWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Not read without a real-time port
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [QUEUE_IDX_W-1:0] rt_reserve_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      DEPTH-1:0] valid_i,           // registered entry valid
    input  logic                   adm_valid_i,
    input  logic [            1:0] leave_count_i,
    input  logic                   adm_rt_i,          // admission of the real-time port
    input  logic [            1:0] rt_leave_count_i,
    output logic [      DEPTH-1:0] alloc_onehot_o,
    output logic [   IdxWidth-1:0] alloc_idx_o,
    output logic                   space_gen_o,
    output logic                   space_rt_o,
    output logic                   spare_gen_o,       // space with OVER_MARGIN entries left over
    output logic                   spare_rt_o
);

  `include "fy_assert.svh"

  localparam int unsigned CountWidth = QUEUE_IDX_W + 1;

  // LOWEST FREE ENTRY
  logic [DEPTH-1:0] free;
  logic [DEPTH-1:0] lower_free;

  assign free = ~valid_i;

  for (genvar i = 0; i < DEPTH; i++) begin : g_lower
    localparam logic [DEPTH-1:0] Below = (DEPTH'(1) << i) - DEPTH'(1);

    assign lower_free[i] = (free & Below) != '0;
  end

  assign alloc_onehot_o = free & ~lower_free;

  always_comb begin
    alloc_idx_o = '0;
    for (int i = 0; i < DEPTH; i++) begin
      alloc_idx_o |= alloc_onehot_o[i] ? IdxWidth'(i) : '0;
    end
  end

  // FREE COUNT
  logic [CountWidth-1:0] free_count_q;
  logic [CountWidth-1:0] free_count_d;

  assign free_count_d = free_count_q + CountWidth'(leave_count_i) - CountWidth'(adm_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= CountWidth'(DEPTH);
    end else begin
      free_count_q <= free_count_d;
    end
  end

  // RESERVE
  // Entries the real-time port holds count against its reserve, so general
  // ports only leave free what the port has not yet taken.
  localparam bit HasRtPort = RT_PORT < MAX_PORTS;

  logic [CountWidth-1:0] rt_count_q;
  logic [CountWidth-1:0] rt_count_d;
  logic [CountWidth-1:0] reserve_left;

  assign rt_count_d = rt_count_q + CountWidth'(adm_rt_i) - CountWidth'(rt_leave_count_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_count_q <= '0;
    end else begin
      rt_count_q <= rt_count_d;
    end
  end

  if (HasRtPort) begin : g_reserve
    logic [CountWidth-1:0] reserve;

    assign reserve = CountWidth'(rt_reserve_i);
    assign reserve_left = (reserve > rt_count_q) ? reserve - rt_count_q : '0;
  end else begin : g_no_reserve
    assign reserve_left = '0;
  end

  // SPACE
  // The request in this cycle is counted, so a grant made now still finds an
  // entry when it arrives next cycle.
  logic [CountWidth-1:0] need_rt;
  logic [CountWidth-1:0] need_gen;

  assign need_rt = CountWidth'(1) + CountWidth'(adm_valid_i);
  assign need_gen = need_rt + reserve_left;

  assign space_rt_o = free_count_q >= need_rt;
  assign space_gen_o = free_count_q >= need_gen;
  assign spare_rt_o = free_count_q >= need_rt + CountWidth'(OVER_MARGIN);
  assign spare_gen_o = free_count_q >= need_gen + CountWidth'(OVER_MARGIN);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [CountWidth-1:0] free_popcount;

  always_comb begin
    free_popcount = '0;
    for (int i = 0; i < DEPTH; i++) begin
      free_popcount += CountWidth'(free[i]);
    end
  end

  `FY_ASSERT(a_free_count, free_count_q == free_popcount, clk_i, rst_ni)
`endif
  `FY_ASSERT(a_adm_has_entry, adm_valid_i |-> free != '0, clk_i, rst_ni)
  `FY_ASSERT(a_rt_adm_valid, adm_rt_i |-> adm_valid_i, clk_i, rst_ni)
  `FY_ASSERT(a_rt_count_range, rt_count_q <= CountWidth'(DEPTH) - free_count_q, clk_i, rst_ni)
  `FY_ASSERT(a_rt_leave_held, CountWidth'(rt_leave_count_i) <= rt_count_q, clk_i, rst_ni)
  `FY_ASSERT(a_alloc_onehot, $onehot0(alloc_onehot_o), clk_i, rst_ni)
  `FY_ASSERT(a_free_count_range, free_count_q <= CountWidth'(DEPTH), clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_space_known, {space_gen_o, space_rt_o, spare_gen_o, spare_rt_o}, clk_i, rst_ni)
  `FY_ASSERT(a_spare_in_space, (!spare_gen_o || space_gen_o) && (!spare_rt_o || space_rt_o), clk_i,
             rst_ni)

endmodule
