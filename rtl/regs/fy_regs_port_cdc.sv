// Counter snapshot and port-clock configuration crossings between pclk and one port's aclk.
module fy_regs_port_cdc
  import fy_pkg::*;
  import fy_regs_pkg::*;
(
    // PCLK SIDE
    input  logic        pclk_i,
    input  logic        prst_ni,
    input  logic        snapshot_i,
    input  logic        clear_i,        // the snapshot also clears the counters
    output logic        busy_o,         // snapshot not yet answered
    output port_stats_t counters_o,     // values of the last snapshot
    input  port_acfg_t  acfg_i,
    input  logic        acfg_write_i,
    // ACLK SIDE
    input  logic        aclk_i,
    input  logic        arst_ni,
    input  port_stats_t stats_i,
    output logic        stats_clear_o,
    output port_acfg_t  acfg_o
);

  `include "fy_assert.svh"

  // RESETS
  // Both crossings are reset by either domain, so no word or acknowledge from
  // before a reset survives it.
  logic link_rst_n;
  logic p_link_rst_n;
  logic a_link_rst_n;
  logic port_rst_n;
  logic port_up;

  assign link_rst_n = arst_ni && prst_ni;

  fy_reset_sync u_p_link_rst_sync (
      .clk_i (pclk_i),
      .rst_ni(link_rst_n),
      .rst_no(p_link_rst_n)
  );

  fy_reset_sync u_a_link_rst_sync (
      .clk_i (aclk_i),
      .rst_ni(link_rst_n),
      .rst_no(a_link_rst_n)
  );

  // The port reset is held for at least two pclk edges by its reset
  // synchronizer and then passed through a data synchronizer, because the
  // snapshot state samples it as a level.
  fy_reset_sync u_port_rst_sync (
      .clk_i (pclk_i),
      .rst_ni(arst_ni),
      .rst_no(port_rst_n)
  );

  fy_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_port_up_sync (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .d_i   (port_rst_n),
      .q_o   (port_up)
  );

  // PCLK SNAPSHOT STATE
  // A port found in reset answers with zeros, which is what its counters
  // hold after the reset.
  logic        owed_q;
  logic        sent_q;
  logic        clear_q;
  logic        request_ready;
  logic        request_accept;
  logic        answer_valid;
  port_stats_t answer;
  port_stats_t counters_q;

  assign request_accept = owed_q && !sent_q && request_ready;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      owed_q     <= 1'b0;
      sent_q     <= 1'b0;
      clear_q    <= 1'b0;
      counters_q <= '0;
    end else begin
      if (snapshot_i) begin
        owed_q  <= 1'b1;
        sent_q  <= 1'b0;
        clear_q <= clear_i;
      end else if (owed_q && sent_q && answer_valid) begin
        owed_q     <= 1'b0;
        sent_q     <= 1'b0;
        counters_q <= answer;
      end else if (owed_q && !port_up) begin
        owed_q     <= 1'b0;
        sent_q     <= 1'b0;
        counters_q <= '0;
      end else if (request_accept) begin
        sent_q <= 1'b1;
      end
    end
  end

  assign busy_o     = owed_q;
  assign counters_o = counters_q;

  // REQUEST TO ACLK
  logic request_valid;
  logic request_clear;

  fy_cdc_handshake #(
      .WIDTH(1)
  ) u_request_handshake (
      .src_clk_i  (pclk_i),
      .src_rst_ni (p_link_rst_n),
      .src_valid_i(owed_q && !sent_q),
      .src_ready_o(request_ready),
      .src_data_i (clear_q),
      .dst_clk_i  (aclk_i),
      .dst_rst_ni (a_link_rst_n),
      .dst_valid_o(request_valid),
      .dst_data_o (request_clear)
  );

  // ACLK CAPTURE
  // The live counters are taken into the return word in the cycle the word is
  // accepted, and the clear pulse is given in that same cycle.
  logic answer_pending_q;
  logic answer_clear_q;
  logic answer_ready;
  logic answer_accept;

  assign answer_accept = answer_pending_q && answer_ready;

  always_ff @(posedge aclk_i or negedge a_link_rst_n) begin
    if (!a_link_rst_n) begin
      answer_pending_q <= 1'b0;
      answer_clear_q   <= 1'b0;
    end else if (request_valid) begin
      answer_pending_q <= 1'b1;
      answer_clear_q   <= request_clear;
    end else if (answer_accept) begin
      answer_pending_q <= 1'b0;
    end
  end

  assign stats_clear_o = answer_accept && answer_clear_q;

  // ANSWER TO PCLK
  fy_cdc_handshake #(
      .WIDTH($bits(port_stats_t))
  ) u_answer_handshake (
      .src_clk_i  (aclk_i),
      .src_rst_ni (a_link_rst_n),
      .src_valid_i(answer_pending_q),
      .src_ready_o(answer_ready),
      .src_data_i (stats_i),
      .dst_clk_i  (pclk_i),
      .dst_rst_ni (p_link_rst_n),
      .dst_valid_o(answer_valid),
      .dst_data_o (answer)
  );

  // PORT-CLOCK CONFIGURATION
  // Sent again after a reset of either side, because both ends of the copy
  // are reset with the link.
  /* verilator lint_off PINCONNECTEMPTY */
  fy_regs_cfg_cdc #(
      .WIDTH      ($bits(port_acfg_t)),
      .RESET_VALUE(PORT_ACFG_RESET)
  ) u_acfg_cdc (
      .src_clk_i    (pclk_i),
      .src_rst_ni   (p_link_rst_n),
      .write_i      (acfg_write_i),
      .resend_i     (1'b0),
      .data_i       (acfg_i),
      .busy_o       (),
      .fresh_o      (),
      .dst_clk_i    (aclk_i),
      .dst_rst_ni   (a_link_rst_n),
      .data_o       (acfg_o),
      .fresh_valid_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ASSERTIONS
  `FY_ASSERT(a_sent_owed, sent_q |-> owed_q, pclk_i, prst_ni)
  `FY_ASSERT(a_no_request_while_answer_pending, request_valid |-> !answer_pending_q, aclk_i,
             a_link_rst_n)
  `FY_ASSERT(a_answer_after_request, answer_valid |-> owed_q && sent_q, pclk_i, p_link_rst_n)
  `FY_ASSERT(a_snapshot_when_idle, snapshot_i |-> !owed_q, pclk_i, prst_ni)
  `FY_ASSERT_KNOWN(a_busy_known, busy_o, pclk_i, prst_ni)
  `FY_ASSERT_KNOWN(a_clear_known, stats_clear_o, aclk_i, a_link_rst_n)

endmodule
