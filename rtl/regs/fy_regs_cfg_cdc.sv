// Whole-word copy of one configuration group from pclk into cclk, resent after every change.
module fy_regs_cfg_cdc #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    // SOURCE
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             write_i,       // a register of the group was written
    input  logic             resend_i,      // the destination was reset
    input  logic [WIDTH-1:0] data_i,
    output logic             busy_o,        // a change has not reached cclk yet
    output logic             fresh_o,       // first copy after a source reset not yet delivered
    // DESTINATION
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic [WIDTH-1:0] data_o,
    output logic             fresh_valid_o  // first copy after a source reset arrives
);

  `include "fy_assert.svh"

  // SOURCE SIDE
  logic dirty_q;
  logic inflight_q;
  logic fresh_q;
  logic src_ready;
  logic accept;
  logic complete;

  assign accept   = dirty_q && src_ready;
  assign complete = inflight_q && src_ready;

  // Dirty stays set when a write lands in the accept cycle, because the
  // captured word is the value from before that write. A word accepted in the
  // cycle the fresh one completes is not fresh.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      dirty_q    <= 1'b1;
      inflight_q <= 1'b0;
      fresh_q    <= 1'b1;
    end else begin
      dirty_q    <= write_i || resend_i || (dirty_q && !accept);
      inflight_q <= accept || (inflight_q && !src_ready);
      if (complete) begin
        fresh_q <= 1'b0;
      end
    end
  end

  assign busy_o  = dirty_q || inflight_q;
  assign fresh_o = fresh_q;

  // CROSSING
  logic           dst_valid;
  logic [WIDTH:0] dst_word;

  fy_cdc_handshake #(
      .WIDTH(WIDTH + 1)
  ) u_handshake (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_valid_i(dirty_q),
      .src_ready_o(src_ready),
      .src_data_i ({fresh_q && !inflight_q, data_i}),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_valid_o(dst_valid),
      .dst_data_o (dst_word)
  );

  // SOURCE RESET SEEN IN CCLK
  // The source cannot send while it is held in reset, so cclk watches a
  // source flag that the reset clears. From the cycle it is seen, the reset
  // values are shown and words from before the reset are dropped, until the
  // first copy sent after the reset (marked fresh) arrives. That copy carries
  // the reset values too unless software has written the group since. The
  // flag crosses instead of the reset net, so the crossing starts at a flop
  // with one load. It falls with the reset and rises at the first source edge
  // after the release, long before the fresh copy can arrive.
  logic src_released_q;  // low while the source is in reset
  logic src_up;
  logic src_down_q;
  logic loaded_q;
  logic take;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_released_q <= 1'b0;
    end else begin
      src_released_q <= 1'b1;
    end
  end

  fy_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_src_reset_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_released_q),
      .q_o   (src_up)
  );

  assign take = dst_valid && (!src_down_q || dst_word[WIDTH]);

  // DESTINATION SIDE
  // Reset values are shown until the first copy arrives after a cclk reset.
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      src_down_q <= 1'b0;
      loaded_q   <= 1'b0;
    end else if (!src_up) begin
      src_down_q <= 1'b1;
      loaded_q   <= 1'b0;
    end else if (take) begin
      src_down_q <= 1'b0;
      loaded_q   <= 1'b1;
    end
  end

  assign data_o        = loaded_q ? dst_word[WIDTH-1:0] : RESET_VALUE;
  assign fresh_valid_o = dst_valid && dst_word[WIDTH];

  // ASSERTIONS
  `FY_ASSERT(a_write_marks_dirty, write_i || resend_i |=> dirty_q, src_clk_i, src_rst_ni)
  `FY_ASSERT(a_fresh_once, fresh_valid_o |=> !fresh_valid_o, dst_clk_i, dst_rst_ni)
  `FY_ASSERT(a_reset_value_in_source_reset, !src_up |=> data_o == RESET_VALUE, dst_clk_i,
             dst_rst_ni)
  `FY_ASSERT_KNOWN(a_data_known, data_o, dst_clk_i, dst_rst_ni)
  // The flag drops with the reset, and a late first stage adds one cycle.
  `FY_ASSERT(a_src_reset_seen, !src_rst_ni [* 3] |=> !src_up, dst_clk_i, dst_rst_ni)
  `FY_ASSERT(a_released_follows_reset, !src_rst_ni |-> !src_released_q, dst_clk_i, dst_rst_ni)

endmodule
