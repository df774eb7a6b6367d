// Age matrix of the command queue.
module fy_mapq_age
  import fy_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [DEPTH-1:0]            valid_i,
    input  logic                        alloc_valid_i,
    input  logic [DEPTH-1:0]            alloc_onehot_i,
    output logic [DEPTH-1:0][DEPTH-1:0] older_o          // [i][j]: j is older than i
);

  `include "fy_assert.svh"

  // MATRIX
  // A new entry is younger than every valid entry. Its column is cleared so
  // no stale bit from an earlier owner of the index makes it look older. A
  // re-armed read keeps its row and column.
  logic [DEPTH-1:0][DEPTH-1:0] older_q;
  logic [DEPTH-1:0][DEPTH-1:0] older_d;
  logic [DEPTH-1:0]            alloc;

  assign alloc = alloc_valid_i ? alloc_onehot_i : '0;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        if (alloc[i]) begin
          older_d[i][j] = valid_i[j];
        end else if (alloc[j]) begin
          older_d[i][j] = 1'b0;
        end else begin
          older_d[i][j] = older_q[i][j];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      older_q <= older_d;
    end
  end

  assign older_o = older_q;

  // ASSERTIONS
  // Among valid entries the matrix is a strict total order.
`ifndef SYNTHESIS
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_i[i] && older_q[i][i]) begin
        order_ok = 1'b0;
      end
      for (int j = 0; j < DEPTH; j++) begin
        if (valid_i[i] && valid_i[j] && (i != j) && (older_q[i][j] == older_q[j][i])) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  `FY_ASSERT(a_total_order, order_ok, clk_i, rst_ni)
`endif
  `FY_ASSERT(a_alloc_free, alloc_valid_i |-> (alloc_onehot_i & valid_i) == '0, clk_i, rst_ni)

endmodule
