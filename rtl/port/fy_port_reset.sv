// Reset handshake between the aclk and cclk halves of a port.
module fy_port_reset
  import fy_port_pkg::*;
(
    // ACLK HALF
    input  logic aclk_i,
    input  logic arst_ni,         // port reset
    output logic a_link_rst_no,   // aclk sides of the crossings
    output logic a_open_o,        // the front may push and pop the crossings
    output logic a_wake_o,        // the handshake needs cclk
    // CCLK HALF
    input  logic cclk_i,
    input  logic crst_ni,         // controller reset
    input  logic c_offer_held_i,  // an offer waits for admission
    output logic c_link_rst_no,   // cclk sides of the crossings
    output logic c_back_rst_no,   // rest of the cclk half
    output logic c_open_o,        // the back end may read the crossings and make new offers
    output logic c_busy_o         // handshake in progress or requested
);

  `include "fy_assert.svh"

  // BOTH DOMAINS IN RESET
  // The handshake state is reset only when both resets are asserted, and
  // then every flop on either side is in reset at the same time.
  logic both_rst_n;
  logic a_both_rst_n;
  logic c_both_rst_n;

  assign both_rst_n = arst_ni || crst_ni;

  fy_reset_sync u_a_both_sync (
      .clk_i (aclk_i),
      .rst_ni(both_rst_n),
      .rst_no(a_both_rst_n)
  );

  fy_reset_sync u_c_both_sync (
      .clk_i (cclk_i),
      .rst_ni(both_rst_n),
      .rst_no(c_both_rst_n)
  );

  // RESET STATES
  // Each reset is seen through a flop of its own domain, so no reset net
  // reaches a data pin.
  logic a_port_up_q;
  logic c_ctrl_up_q;

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      a_port_up_q <= 1'b0;
    end else begin
      a_port_up_q <= 1'b1;
    end
  end

  always_ff @(posedge cclk_i or negedge crst_ni) begin
    if (!crst_ni) begin
      c_ctrl_up_q <= 1'b0;
    end else begin
      c_ctrl_up_q <= 1'b1;
    end
  end

  // ACLK SIDE
  link_state_e a_state_q;
  link_state_e c_state_q;
  link_state_e a_state_d;
  logic        a_port_up;
  logic        a_ctrl_up;
  logic        a_peer_down;
  logic        a_cause;

  fy_sync #(
      .WIDTH (1),
      .STAGES(LINK_SYNC_STAGES)
  ) u_a_port_sync (
      .clk_i (aclk_i),
      .rst_ni(a_both_rst_n),
      .d_i   (a_port_up_q),
      .q_o   (a_port_up)
  );

  fy_sync #(
      .WIDTH (1),
      .STAGES(LINK_SYNC_STAGES)
  ) u_a_ctrl_sync (
      .clk_i (aclk_i),
      .rst_ni(a_both_rst_n),
      .d_i   (c_ctrl_up_q),
      .q_o   (a_ctrl_up)
  );

  fy_sync #(
      .WIDTH      (1),
      .STAGES     (LINK_SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_a_peer_sync (
      .clk_i (aclk_i),
      .rst_ni(a_both_rst_n),
      .d_i   (c_state_q[0]),
      .q_o   (a_peer_down)
  );

  assign a_cause = !a_port_up || !a_ctrl_up;

  always_comb begin
    a_state_d = a_state_q;
    unique case (a_state_q)
      LINK_OPEN: if (a_cause) a_state_d = LINK_STOP;
      LINK_STOP: if (a_peer_down) a_state_d = LINK_DOWN;
      LINK_DOWN: if (!a_cause) a_state_d = LINK_LEAVE;
      LINK_LEAVE: if (!a_peer_down) a_state_d = LINK_OPEN;
      default: a_state_d = LINK_DOWN;
    endcase
  end

  always_ff @(posedge aclk_i or negedge a_both_rst_n) begin
    if (!a_both_rst_n) begin
      a_state_q <= LINK_DOWN;
    end else begin
      a_state_q <= a_state_d;
    end
  end

  assign a_link_rst_no = !a_state_q[0] && a_both_rst_n;
  assign a_open_o      = (a_state_q == LINK_OPEN) && !a_cause;
  assign a_wake_o      = (a_state_q == LINK_STOP) || (a_state_q == LINK_LEAVE);

  // CCLK SIDE
  // The request is the held state of the aclk side, so a port reset that
  // begins and ends inside a controller reset still runs the handshake.
  link_state_e c_state_d;
  logic        c_request;
  logic        c_peer_down;

  fy_sync #(
      .WIDTH      (1),
      .STAGES     (LINK_SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_c_request_sync (
      .clk_i (cclk_i),
      .rst_ni(c_both_rst_n),
      .d_i   (a_state_q[1]),
      .q_o   (c_request)
  );

  fy_sync #(
      .WIDTH      (1),
      .STAGES     (LINK_SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_c_peer_sync (
      .clk_i (cclk_i),
      .rst_ni(c_both_rst_n),
      .d_i   (a_state_q[0]),
      .q_o   (c_peer_down)
  );

  // An offer that waits for admission is kept until it is taken, because
  // fy_qos may grant it in any cycle. c_offer_held_i falls asynchronously
  // with a controller reset, and the step it enables changes one bit only.
  always_comb begin
    c_state_d = c_state_q;
    unique case (c_state_q)
      LINK_OPEN: if (c_request) c_state_d = LINK_STOP;
      LINK_STOP: if (!c_offer_held_i) c_state_d = LINK_DOWN;
      LINK_DOWN: if (c_peer_down && !c_request) c_state_d = LINK_LEAVE;
      LINK_LEAVE: c_state_d = LINK_OPEN;
      default: c_state_d = LINK_DOWN;
    endcase
  end

  always_ff @(posedge cclk_i or negedge c_both_rst_n) begin
    if (!c_both_rst_n) begin
      c_state_q <= LINK_DOWN;
    end else begin
      c_state_q <= c_state_d;
    end
  end

  // A controller reset can end before its request has come back from the
  // aclk side, so the back end stays in reset and the crossings stay closed
  // until the handshake has reset the crossings as well. The request is
  // seen because c_ctrl_up_q stays low for at least three cclk cycles, longer
  // than an aclk cycle at every set point.
  logic c_flushed_q;

  always_ff @(posedge cclk_i or negedge crst_ni) begin
    if (!crst_ni) begin
      c_flushed_q <= 1'b0;
    end else if (c_state_q == LINK_DOWN) begin
      c_flushed_q <= 1'b1;
    end
  end

  // A half parked in reset while the port reset lasts needs no clock, so
  // cclk may stop again until the release begins.
  assign c_link_rst_no = !c_state_q[0] && c_both_rst_n;
  assign c_back_rst_no = c_link_rst_no && c_flushed_q;
  assign c_open_o = (c_state_q == LINK_OPEN) && c_flushed_q;
  assign c_busy_o      = (c_state_q == LINK_STOP) || (c_state_q == LINK_LEAVE)
      || (c_state_q == LINK_OPEN && (c_request || !c_flushed_q))
      || (c_state_q == LINK_DOWN && !c_request);

  // ASSERTIONS
  `FY_ASSERT(a_a_one_step, $onehot0(a_state_q ^ $past(a_state_q)), aclk_i, a_both_rst_n)
  `FY_ASSERT(a_c_one_step, $onehot0(c_state_q ^ $past(c_state_q)), cclk_i, c_both_rst_n)
  `FY_ASSERT(a_c_down_on_request, $rose(c_state_q[0]) |-> $past(c_request), cclk_i, c_both_rst_n)
  `FY_ASSERT(a_a_down_after_peer, $rose(a_state_q[0]) |-> $past(a_peer_down), aclk_i, a_both_rst_n)
  `FY_ASSERT(a_c_up_after_peer, $fell(c_state_q[0]) |-> $past(c_peer_down && !c_request, 2),
             cclk_i, c_both_rst_n)
  `FY_ASSERT(a_a_up_after_peer, $fell(a_state_q[0]) |-> $past(!a_peer_down), aclk_i, a_both_rst_n)
  `FY_ASSERT(a_request_held, a_state_q[1] && a_cause |=> a_state_q[1], aclk_i, a_both_rst_n)
  `FY_ASSERT_KNOWN(a_a_state_known, a_state_q, aclk_i, a_both_rst_n)
  `FY_ASSERT_KNOWN(a_c_state_known, c_state_q, cclk_i, c_both_rst_n)

endmodule
