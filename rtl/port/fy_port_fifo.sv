// Small synchronous FIFO in flops with the head word visible.
module fy_port_fifo #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic [     WIDTH-1:0] data_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output logic                  valid_o,
    output logic [     WIDTH-1:0] data_o,
    output logic [CountWidth-1:0] count_o
);

  `include "fy_assert.svh"

  // PARAMETER CHECK
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("fy_port_fifo: DEPTH must be a power of two, at least 2");
  end

  // STORAGE
  logic [DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [AddrWidth-1:0] write_ptr_q;
  logic [AddrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= write_ptr_q + AddrWidth'(1);
      end
      if (pop_i) begin
        read_ptr_q <= read_ptr_q + AddrWidth'(1);
      end
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  assign full_o  = count_q == CountWidth'(DEPTH);
  assign valid_o = count_q != '0;
  assign data_o  = mem_q[read_ptr_q];
  assign count_o = count_q;

  // ASSERTIONS
  `FY_ASSERT(a_no_overflow, !(push_i && full_o), clk_i, rst_ni)
  `FY_ASSERT(a_no_underflow, !(pop_i && !valid_o), clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_push_known, push_i, clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_pop_known, pop_i, clk_i, rst_ni)

endmodule
