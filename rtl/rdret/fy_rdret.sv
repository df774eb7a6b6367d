// Read return for one channel: tag FIFO, retry, ROB write and error window.
module fy_rdret
  import fy_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Only the error window and threshold are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_cfg_t                      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [       SP_W-1:0] cur_sp_i,
    // READ TAGS
    input  logic                           tag_valid_i,
    input  logic         [QUEUE_IDX_W-1:0] tag_idx_i,
    // Only the state, port, slot and retry flag of an entry are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  queue_entry_t [      DEPTH-1:0] entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // PHY READ DATA
    input  logic                           phy_rd_valid_i,
    input  logic         [ AXI_DATA_W-1:0] phy_rd_data_i,
    input  logic                           phy_rd_err_i,
    // QUEUE
    output logic                           done_valid_o,
    output logic         [QUEUE_IDX_W-1:0] done_idx_o,
    output logic                           rearm_valid_o,
    output logic         [QUEUE_IDX_W-1:0] rearm_idx_o,
    // ROB
    output logic                           rob_wr_valid_o,
    output rob_wr_t                        rob_wr_o,
    // STATUS
    output logic                           inflight_o,
    output logic                           step_down_o,
    output logic                           err_at_floor_o,
    output logic         [           15:0] err_count_o,
    output logic         [           31:0] err_total_o
);

  `include "fy_assert.svh"

  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam int unsigned WindowWidth = 24;
  localparam int unsigned ErrWidth = 16;

  // TAG FIFO
  // Every issued read holds its entry until it is done, so the FIFO never
  // holds more tags than the queue has entries. A tag keeps the attempt it
  // was issued with, which must match the retry flag of its entry on return.
  logic [      DEPTH-1:0][QUEUE_IDX_W-1:0] tag_q;
  logic [      DEPTH-1:0]                  attempt_q;
  logic [   PtrWidth-1:0]                  wr_ptr_q;
  logic [   PtrWidth-1:0]                  rd_ptr_q;
  logic [ CountWidth-1:0]                  count_q;
  logic                                    push;
  logic                                    pop;
  logic [QUEUE_IDX_W-1:0]                  head;
  logic                                    head_attempt;
  logic                                    push_attempt;

  assign push = tag_valid_i;
  assign pop = phy_rd_valid_i;
  assign head = tag_q[rd_ptr_q];
  assign head_attempt = attempt_q[rd_ptr_q];

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PtrWidth'(1);
  endfunction

  always_comb begin
    push_attempt = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (tag_idx_i == QUEUE_IDX_W'(i)) begin
        push_attempt = entry_i[i].retried;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q     <= '0;
      attempt_q <= '0;
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      count_q   <= '0;
    end else begin
      if (push) begin
        tag_q[wr_ptr_q]     <= tag_idx_i;
        attempt_q[wr_ptr_q] <= push_attempt;
        wr_ptr_q            <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // RETURN
  // A first error discards the data and re-arms the entry, which keeps its
  // age. A second error goes to the ROB with the error flag.
  logic         first_error;
  // Only the port and slot are used here, the state only by the checks.
  /* verilator lint_off UNUSEDSIGNAL */
  queue_entry_t head_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    head_entry = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (head == QUEUE_IDX_W'(i)) begin
        head_entry = entry_i[i];
      end
    end
  end

  assign first_error = phy_rd_err_i && !head_attempt;

  logic                   done_valid_q;
  logic                   rearm_valid_q;
  logic [QUEUE_IDX_W-1:0] return_idx_q;
  logic [     PORT_W-1:0] rob_port_q;
  logic [ ROB_SLOT_W-1:0] rob_slot_q;
  logic                   rob_err_q;
  logic [ AXI_DATA_W-1:0] rob_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q  <= 1'b0;
      rearm_valid_q <= 1'b0;
      return_idx_q  <= '0;
      rob_port_q    <= '0;
      rob_slot_q    <= '0;
      rob_err_q     <= 1'b0;
    end else begin
      done_valid_q  <= pop && !first_error;
      rearm_valid_q <= pop && first_error;
      if (pop) begin
        return_idx_q <= head;
        rob_port_q   <= head_entry.port;
        rob_slot_q   <= head_entry.slot;
        rob_err_q    <= phy_rd_err_i;
      end
    end
  end

  // Read data is not control state and is qualified by the valid above.
  always_ff @(posedge clk_i) begin
    if (pop) begin
      rob_data_q <= phy_rd_data_i;
    end
  end

  assign done_valid_o   = done_valid_q;
  assign done_idx_o     = return_idx_q;
  assign rearm_valid_o  = rearm_valid_q;
  assign rearm_idx_o    = return_idx_q;
  assign rob_wr_valid_o = done_valid_q;
  assign rob_wr_o.port  = rob_port_q;
  assign rob_wr_o.slot  = rob_slot_q;
  assign rob_wr_o.err   = rob_err_q;
  assign rob_wr_o.data  = rob_data_q;

  assign inflight_o     = (count_q != '0) || done_valid_q || rearm_valid_q;

  // ERROR WINDOW
  // The cycle counter runs from one, so it is compared with the window length
  // directly and a window of zero cycles acts as one. The error of the last
  // cycle of a window counts in that window. The step-down request pulses
  // once in every window over the threshold, at SP2 too, because the
  // sequencer raises the interrupt event from it and keeps the floor itself.
  logic [WindowWidth-1:0] window_count_q;
  logic [   ErrWidth-1:0] err_count_q;
  logic [   ErrWidth-1:0] err_sum;
  logic                   excess_q;
  logic                   excess_now;
  logic                   new_excess;
  logic                   window_end;
  logic                   step_down_q;
  logic                   floor_q;
  logic                   at_floor;

  assign window_end = window_count_q >= cfg_i.err_window;
  assign err_sum = (phy_rd_valid_i && phy_rd_err_i && (err_count_q != '1)) ?
      err_count_q + ErrWidth'(1) : err_count_q;
  assign excess_now = err_sum > cfg_i.err_thresh;
  assign new_excess = excess_now && !excess_q;
  assign at_floor = cur_sp_i == SP2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= WindowWidth'(1);
      err_count_q    <= '0;
      excess_q       <= 1'b0;
      step_down_q    <= 1'b0;
      floor_q        <= 1'b0;
    end else begin
      step_down_q <= new_excess;
      if (window_end) begin
        window_count_q <= WindowWidth'(1);
        err_count_q    <= '0;
        excess_q       <= 1'b0;
      end else begin
        window_count_q <= window_count_q + WindowWidth'(1);
        err_count_q    <= err_sum;
        excess_q       <= excess_q || excess_now;
      end
      if (new_excess && at_floor) begin
        floor_q <= 1'b1;
      end else if (window_end && !excess_q && !excess_now) begin
        floor_q <= 1'b0;
      end
    end
  end

  assign step_down_o    = step_down_q;
  assign err_at_floor_o = floor_q;
  assign err_count_o    = err_count_q;

  // ERRORS SINCE RESET
  logic [31:0] err_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_total_q <= '0;
    end else if (phy_rd_valid_i && phy_rd_err_i && (err_total_q != '1)) begin
      err_total_q <= err_total_q + 32'd1;
    end
  end

  assign err_total_o = err_total_q;

  // ASSERTIONS
  `FY_ASSERT(a_return_has_tag, phy_rd_valid_i |-> count_q != '0, clk_i, rst_ni)
  `FY_ASSERT(a_tag_room, push && !pop |-> 32'(count_q) < DEPTH, clk_i, rst_ni)
  `FY_ASSERT(a_tag_idx_range, push |-> 32'(tag_idx_i) < DEPTH, clk_i, rst_ni)
`ifndef SYNTHESIS
  // Read only by the assertion below, which lint does not count as a use.
  /* verilator lint_off UNUSEDSIGNAL */
  queue_entry_t tag_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    tag_entry = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (tag_idx_i == QUEUE_IDX_W'(i)) begin
        tag_entry = entry_i[i];
      end
    end
  end

  `FY_ASSERT(a_tag_entry, push |-> tag_entry.valid && !tag_entry.write, clk_i, rst_ni)
`endif
  `FY_ASSERT(a_return_entry, pop |-> head_entry.valid && !head_entry.write && head_entry.issued,
             clk_i, rst_ni)
  `FY_ASSERT(a_return_attempt, pop |-> head_attempt == head_entry.retried, clk_i, rst_ni)
  `FY_ASSERT(a_one_outcome, !(done_valid_q && rearm_valid_q), clk_i, rst_ni)
  `FY_ASSERT(a_rob_with_done, rob_wr_valid_o == done_valid_o, clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_valid_known, {done_valid_o, rearm_valid_o, inflight_o, step_down_o}, clk_i,
                   rst_ni)
  `FY_ASSERT(a_return_known, pop |-> !$isunknown({phy_rd_err_i, head}), clk_i, rst_ni)
  `FY_ASSERT(a_total_not_below_window, err_total_q >= 32'(err_count_q), clk_i, rst_ni)
  `FY_ASSERT(a_step_over_thresh, step_down_q |-> $past(excess_now), clk_i, rst_ni)
  `FY_ASSERT(a_step_once_per_window, step_down_q |-> !$past(excess_q), clk_i, rst_ni)

endmodule
