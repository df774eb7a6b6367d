// Asynchronous FIFO with Gray-coded pointers and a first-word-fall-through read side.
module fy_async_fifo #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned SYNC_STAGES = 2,  // read pointer into wclk
    parameter int unsigned READ_SYNC_STAGES = SYNC_STAGES,  // write pointer into rclk
    localparam int unsigned AddrWidth = $clog2(DEPTH),
    localparam int unsigned PtrWidth = AddrWidth + 1
) (
    // WRITE SIDE
    input  logic                wclk_i,
    input  logic                wrst_ni,
    input  logic                w_valid_i,
    output logic                w_ready_o,
    input  logic [   WIDTH-1:0] w_data_i,
    output logic [PtrWidth-1:0] w_level_o,  // entries, seen from the write side

    // READ SIDE
    input  logic             rclk_i,
    input  logic             rrst_ni,
    output logic             r_valid_o,
    input  logic             r_ready_i,
    output logic [WIDTH-1:0] r_data_o
);

  `include "fy_assert.svh"

  // PARAMETER CHECK
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("fy_async_fifo: DEPTH must be a power of two, at least 2");
  end

  function automatic logic [PtrWidth-1:0] bin_to_gray(input logic [PtrWidth-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PtrWidth-1:0] gray_to_bin(input logic [PtrWidth-1:0] gray);
    logic [PtrWidth-1:0] bin;
    bin[PtrWidth-1] = gray[PtrWidth-1];
    for (int i = PtrWidth - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // STORAGE
  logic [   DEPTH-1:0][WIDTH-1:0] mem_q;

  // POINTERS
  logic [PtrWidth-1:0]            w_ptr_gray_q;
  logic [PtrWidth-1:0]            r_ptr_gray_q;

  // WRITE POINTER
  // Only the Gray code is stored. A push sampled in the edge where the other
  // half's logic is reset then leaves it at the old or the new value.
  logic                           w_run_q;
  logic                           w_push;
  logic [PtrWidth-1:0]            w_ptr_bin;
  logic [PtrWidth-1:0]            w_ptr_bin_d;
  logic [PtrWidth-1:0]            w_rptr_gray;
  logic [PtrWidth-1:0]            w_rptr_bin;
  logic [PtrWidth-1:0]            w_level_q;
  logic                           w_full;

  fy_sync #(
      .WIDTH (PtrWidth),
      .STAGES(SYNC_STAGES)
  ) u_rptr_sync (
      .clk_i (wclk_i),
      .rst_ni(wrst_ni),
      .d_i   (r_ptr_gray_q),
      .q_o   (w_rptr_gray)
  );

  assign w_ptr_bin = gray_to_bin(w_ptr_gray_q);
  assign w_rptr_bin = gray_to_bin(w_rptr_gray);
  assign w_full = (w_ptr_bin[AddrWidth] != w_rptr_bin[AddrWidth]) &&
      (w_ptr_bin[AddrWidth-1:0] == w_rptr_bin[AddrWidth-1:0]);
  assign w_ready_o = w_run_q && !w_full;
  assign w_push = w_valid_i && w_ready_o;
  assign w_ptr_bin_d = w_ptr_bin + PtrWidth'(w_push);

  always_ff @(posedge wclk_i or negedge wrst_ni) begin
    if (!wrst_ni) begin
      w_run_q      <= 1'b0;
      w_ptr_gray_q <= '0;
      w_level_q    <= '0;
    end else begin
      w_run_q      <= 1'b1;
      w_ptr_gray_q <= bin_to_gray(w_ptr_bin_d);
      w_level_q    <= w_ptr_bin_d - w_rptr_bin;
    end
  end

  always_ff @(posedge wclk_i) begin
    if (w_push) begin
      mem_q[w_ptr_bin[AddrWidth-1:0]] <= w_data_i;
    end
  end

  assign w_level_o = w_level_q;

  // READ POINTER
  logic                r_run_q;
  logic                r_pop;
  logic [PtrWidth-1:0] r_ptr_bin;
  logic [PtrWidth-1:0] r_ptr_bin_d;
  logic [PtrWidth-1:0] r_wptr_gray;

  fy_sync #(
      .WIDTH (PtrWidth),
      .STAGES(READ_SYNC_STAGES)
  ) u_wptr_sync (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .d_i   (w_ptr_gray_q),
      .q_o   (r_wptr_gray)
  );

  assign r_valid_o = r_ptr_gray_q != r_wptr_gray;
  assign r_pop = r_valid_o && r_ready_i;
  assign r_ptr_bin = gray_to_bin(r_ptr_gray_q);
  assign r_ptr_bin_d = r_ptr_bin + PtrWidth'(r_pop);
  assign r_data_o = mem_q[r_ptr_bin[AddrWidth-1:0]];

  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) begin
      r_run_q      <= 1'b0;
      r_ptr_gray_q <= '0;
    end else begin
      r_run_q      <= 1'b1;
      r_ptr_gray_q <= bin_to_gray(r_ptr_bin_d);
    end
  end

  // RESET ORDER
  // The two sides may be reset one after the other, as long as the side
  // still running neither pushes nor pops once the other has been reset, and
  // the first side stays in reset until the second has entered it. Each side
  // tracks whether it saw the other running and then in reset since its own
  // last reset. These flops exist for the checks only.
  logic w_peer_up_q;
  logic w_peer_lost_q;  // read side reset while this side ran
  logic w_peer_lost;
  logic r_peer_up_q;
  logic r_peer_lost_q;  // write side reset while this side ran
  logic r_peer_lost;

`ifndef SYNTHESIS
  always_ff @(posedge wclk_i or negedge wrst_ni) begin
    if (!wrst_ni) begin
      w_peer_up_q   <= 1'b0;
      w_peer_lost_q <= 1'b0;
    end else begin
      w_peer_up_q   <= w_peer_up_q || r_run_q;
      w_peer_lost_q <= w_peer_lost;
    end
  end

  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) begin
      r_peer_up_q   <= 1'b0;
      r_peer_lost_q <= 1'b0;
    end else begin
      r_peer_up_q   <= r_peer_up_q || w_run_q;
      r_peer_lost_q <= r_peer_lost;
    end
  end

  assign w_peer_lost = w_peer_lost_q || (w_peer_up_q && !r_run_q);
  assign r_peer_lost = r_peer_lost_q || (r_peer_up_q && !w_run_q);
`else
  assign w_peer_lost   = 1'b0;
  assign r_peer_lost   = 1'b0;
  assign w_peer_up_q   = 1'b0;
  assign w_peer_lost_q = 1'b0;
  assign r_peer_up_q   = 1'b0;
  assign r_peer_lost_q = 1'b0;
`endif

  // ASSERTIONS
  // Once the other side has been reset, this side's view of it is stale, so
  // the checks on levels and held data stop until this side is reset too.
  `FY_ASSERT_KNOWN(a_w_ready_known, w_ready_o, wclk_i, wrst_ni)
  `FY_ASSERT_KNOWN(a_r_valid_known, r_valid_o, rclk_i, rrst_ni)
  `FY_ASSERT_KNOWN(a_r_data_known, (r_valid_o && !r_peer_lost) ? r_data_o : '0, rclk_i, rrst_ni)
  `FY_ASSERT(a_level_bound, w_peer_lost || w_level_o <= PtrWidth'(DEPTH), wclk_i, wrst_ni)
  `FY_ASSERT(a_w_gray_step, $onehot0(w_ptr_gray_q ^ $past(w_ptr_gray_q)), wclk_i, wrst_ni)
  `FY_ASSERT(a_r_gray_step, $onehot0(r_ptr_gray_q ^ $past(r_ptr_gray_q)), rclk_i, rrst_ni)
  `FY_ASSERT(a_r_hold, r_valid_o && !r_ready_i |=> r_peer_lost || (r_valid_o && $stable(r_data_o)),
             rclk_i, rrst_ni)

  // A reset of one side is flagged when the other side goes on pushing or
  // popping, or when the side reset first leaves reset before the other has
  // entered it.
  `FY_ASSERT(a_no_read_reset_alone, w_peer_lost |-> !w_valid_i, wclk_i, wrst_ni)
  `FY_ASSERT(a_no_write_reset_alone, r_peer_lost |-> !r_ready_i, rclk_i, rrst_ni)
  `FY_ASSERT(a_read_held_in_reset, w_peer_lost_q |-> !r_run_q, wclk_i, wrst_ni)
  `FY_ASSERT(a_write_held_in_reset, r_peer_lost_q |-> !w_run_q, rclk_i, rrst_ni)

endmodule
