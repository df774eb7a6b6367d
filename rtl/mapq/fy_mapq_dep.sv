// Same-block dependency vectors of the command queue.
module fy_mapq_dep
  import fy_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic       [DEPTH-1:0]            valid_i,
    input  logic       [DEPTH-1:0]            write_i,
    input  dram_addr_t [DEPTH-1:0]            block_i,
    input  logic       [DEPTH-1:0]            leave_i,
    input  logic                              alloc_valid_i,
    input  logic       [DEPTH-1:0]            alloc_onehot_i,
    input  logic                              adm_write_i,
    input  dram_addr_t                        adm_block_i,
    output logic       [DEPTH-1:0][DEPTH-1:0] dep_o,           // [i][j]: i waits on j
    output logic       [DEPTH-1:0]            eligible_o
);

  `include "fy_assert.svh"

  // ADMISSION MATCH
  // An entry that leaves in the admission cycle is not matched, because its
  // leave event is seen only now and would never clear the new bit.
  logic [DEPTH-1:0] match;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      match[j] = valid_i[j] && !leave_i[j] && (block_i[j] == adm_block_i) &&
          (adm_write_i || write_i[j]);
    end
  end

  // MATRIX
  logic [DEPTH-1:0][DEPTH-1:0] dep_q;
  logic [DEPTH-1:0][DEPTH-1:0] dep_d;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if (alloc_valid_i && alloc_onehot_i[i]) begin
        dep_d[i] = match;
      end else begin
        dep_d[i] = dep_q[i] & ~leave_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dep_q <= '0;
    end else begin
      dep_q <= dep_d;
    end
  end

  assign dep_o = dep_q;

  for (genvar i = 0; i < DEPTH; i++) begin : g_eligible
    assign eligible_o[i] = dep_q[i] == '0;
  end

  // ASSERTIONS
  // A bit always names two valid entries, and an entry leaves only with an
  // empty vector.
`ifndef SYNTHESIS
  logic bits_valid;
  logic leave_clean;

  always_comb begin
    bits_valid  = 1'b1;
    leave_clean = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if ((dep_q[i] != '0) && !valid_i[i]) begin
        bits_valid = 1'b0;
      end
      if ((dep_q[i] & ~valid_i) != '0) begin
        bits_valid = 1'b0;
      end
      if (dep_q[i][i]) begin
        bits_valid = 1'b0;
      end
      if (leave_i[i] && (dep_q[i] != '0)) begin
        leave_clean = 1'b0;
      end
    end
  end

  `FY_ASSERT(a_bits_valid, bits_valid, clk_i, rst_ni)
  `FY_ASSERT(a_leave_clean, leave_clean, clk_i, rst_ni)
`endif
  `FY_ASSERT(a_leave_valid, (leave_i & ~valid_i) == '0, clk_i, rst_ni)

endmodule
