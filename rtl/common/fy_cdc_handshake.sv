// Four-phase request and acknowledge carrying one word between two clock domains.
//
// A reset of either side alone takes the link down and up again. The source
// transfers only while the destination echoes src_up, and the destination
// raises the echo only after it has seen the source stopped and its own
// request and acknowledge low, so no acknowledge from before a reset can pass
// for one of a new word. A word in flight across a reset of either side is
// delivered at most once or dropped.
module fy_cdc_handshake #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned SYNC_STAGES = 2
) (
    // SOURCE
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_valid_i,
    output logic             src_ready_o,
    input  logic [WIDTH-1:0] src_data_i,

    // DESTINATION
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic             dst_valid_o,
    output logic [WIDTH-1:0] dst_data_o
);

  `include "fy_assert.svh"

  // CROSSING REGISTERS
  logic             src_up_q;  // link raised by the source
  logic             src_run_q;  // source transfers words
  logic             src_req_q;
  logic [WIDTH-1:0] src_data_q;
  logic             dst_echo_q;  // link raised by the destination
  logic             dst_ack_q;

  // SOURCE
  logic             src_ack;
  logic             src_echo;
  logic             src_accept;

  fy_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack)
  );

  // Resets high so that a stale value after a source reset is never taken as
  // the echo having fallen.
  fy_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_echo_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_echo_q),
      .q_o   (src_echo)
  );

  assign src_ready_o = src_run_q && src_echo && !src_req_q && !src_ack;
  assign src_accept  = src_valid_i && src_ready_o;

  // Link states: down, up, running. A running source that sees the echo fall
  // drops its request and goes down again.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_up_q  <= 1'b0;
      src_run_q <= 1'b0;
      src_req_q <= 1'b0;
    end else if (!src_up_q) begin
      src_up_q <= !src_echo;
    end else if (!src_run_q) begin
      src_run_q <= src_echo;
    end else if (!src_echo) begin
      src_up_q  <= 1'b0;
      src_run_q <= 1'b0;
      src_req_q <= 1'b0;
    end else if (src_accept) begin
      src_req_q <= 1'b1;
    end else if (src_ack) begin
      src_req_q <= 1'b0;
    end
  end

  // The word has no reset, so it stays stable while the destination may still
  // capture a request cut short by a source reset.
  always_ff @(posedge src_clk_i) begin
    if (src_accept) begin
      src_data_q <= src_data_i;
    end
  end

  // DESTINATION
  logic             dst_req;
  logic             dst_up;
  logic             dst_running;
  logic             dst_capture;
  logic             dst_armed_q;
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;

  fy_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req)
  );

  fy_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_up_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_up_q),
      .q_o   (dst_up)
  );

  // Resets high so that after a destination reset the source is taken as
  // running until seen otherwise.
  fy_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_run_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_run_q),
      .q_o   (dst_running)
  );

  assign dst_capture = dst_req && !dst_ack_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_armed_q <= 1'b0;
      dst_echo_q  <= 1'b0;
      dst_ack_q   <= 1'b0;
      dst_valid_q <= 1'b0;
      dst_data_q  <= '0;
    end else begin
      if (!dst_running && !dst_req && !dst_ack_q) begin
        dst_armed_q <= 1'b1;
      end
      dst_echo_q  <= dst_armed_q && dst_up;
      dst_ack_q   <= dst_req;
      dst_valid_q <= dst_capture;
      if (dst_capture) begin
        dst_data_q <= src_data_q;
      end
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

  // ASSERTIONS
  `FY_ASSERT_KNOWN(a_src_ready_known, src_ready_o, src_clk_i, src_rst_ni)
  `FY_ASSERT_KNOWN(a_dst_valid_known, dst_valid_o, dst_clk_i, dst_rst_ni)
  `FY_ASSERT_KNOWN(a_dst_data_known, dst_data_o, dst_clk_i, dst_rst_ni)
  `FY_ASSERT(a_src_ready_idle, src_ready_o |-> !src_req_q && src_run_q, src_clk_i, src_rst_ni)
  `FY_ASSERT(a_src_run_up, src_run_q |-> src_up_q, src_clk_i, src_rst_ni)
  `FY_ASSERT(a_src_data_hold, !src_accept |=> $stable(src_data_q), src_clk_i, src_rst_ni)
  // Reads the destination register directly. An acknowledge still high at an
  // accept would later be taken as the acknowledge of the new word.
  `FY_ASSERT(a_accept_ack_low, src_accept |-> !dst_ack_q, src_clk_i, src_rst_ni)
  `FY_ASSERT(a_capture_stable, dst_capture |-> $stable(src_data_q), dst_clk_i, dst_rst_ni)
  `FY_ASSERT(a_dst_pulse, dst_valid_o |=> !dst_valid_o, dst_clk_i, dst_rst_ni)
  `FY_ASSERT(a_dst_data_hold, $changed(dst_data_o) |-> dst_valid_o, dst_clk_i, dst_rst_ni)

endmodule
