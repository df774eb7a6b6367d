// APB4 register file with shadowed set-point tables and clock-crossing of configuration.
module fy_regs
  import fy_pkg::*;
  import fy_regs_pkg::*;
#(
    parameter int unsigned NUM_PORTS = MAX_PORTS,
    parameter int unsigned APB_ADDR_W = 12,
    parameter int unsigned RT_RESERVE_MIN = 0  // least PAGE.RT_RESERVE, 0 without a real-time port
) (
    // APB
    input  logic                          pclk_i,
    input  logic                          prst_ni,
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic         [APB_ADDR_W-1:0] paddr_i,
    input  logic         [          31:0] pwdata_i,
    input  logic         [           3:0] pstrb_i,
    input  logic         [           2:0] pprot_i,
    output logic         [          31:0] prdata_o,
    output logic                          pready_o,
    output logic                          pslverr_o,
    output logic                          irq_o,
    output logic                          wake_o,
    // CONTROLLER SIDE
    input  logic                          cclk_i,
    input  logic                          crst_ni,
    output ctrl_cfg_t                     cfg_o,
    output port_cfg_t    [ NUM_PORTS-1:0] port_cfg_o,
    output logic                          sw_cmd_valid_o,
    output sw_cmd_t                       sw_cmd_o,
    input  logic                          table_req_i,
    input  logic         [      SP_W-1:0] table_sp_i,
    output logic                          table_valid_o,
    output timing_t                       table_timing_o,
    output mrw_table_t                    table_mrw_o,
    input  ctrl_status_t                  status_i,
    input  ctrl_event_t                   event_i,
    output logic                          status_busy_o,
    // PORT CLOCKS
    input  logic         [ NUM_PORTS-1:0] aclk_i,
    input  logic         [ NUM_PORTS-1:0] arst_ni,
    input  port_stats_t  [ NUM_PORTS-1:0] port_stats_i,
    output logic         [ NUM_PORTS-1:0] stats_clear_o,
    output port_acfg_t   [ NUM_PORTS-1:0] port_acfg_o
);

  `include "fy_assert.svh"

  // The protection type is ignored, every access is served alike.
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // REGISTER FILE
  ctrl_cfg_t                    reg_cfg;
  port_cfg_t    [NUM_PORTS-1:0] reg_port_cfg;
  timing_t      [   NUM_SP-1:0] reg_timing;
  mrw_table_t   [   NUM_SP-1:0] reg_mrw;
  logic                         ctrl_write;
  logic         [NUM_PORTS-1:0] port_write;
  logic                         cmd_write;
  sw_cmd_t                      cmd_word;
  logic                         cmd_pending_q;
  logic         [   NUM_SP-1:0] table_protect;
  ctrl_status_t                 status_sync;
  ctrl_event_t                  event_sync;
  port_acfg_t                   reg_acfg;
  logic                         acfg_write;
  logic                         snapshot;
  logic                         snapshot_clear;
  logic         [NUM_PORTS-1:0] snapshot_busy;
  port_stats_t  [NUM_PORTS-1:0] counters;

  fy_regs_file #(
      .NUM_PORTS     (NUM_PORTS),
      .APB_ADDR_W    (APB_ADDR_W),
      .RT_RESERVE_MIN(RT_RESERVE_MIN)
  ) u_file (
      .pclk_i          (pclk_i),
      .rst_ni          (prst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .cfg_o           (reg_cfg),
      .port_cfg_o      (reg_port_cfg),
      .timing_o        (reg_timing),
      .mrw_o           (reg_mrw),
      .ctrl_write_o    (ctrl_write),
      .port_write_o    (port_write),
      .acfg_o          (reg_acfg),
      .acfg_write_o    (acfg_write),
      .snapshot_o      (snapshot),
      .snapshot_clear_o(snapshot_clear),
      .snapshot_busy_i (|snapshot_busy),
      .counters_i      (counters),
      .cmd_write_o     (cmd_write),
      .cmd_o           (cmd_word),
      .cmd_pending_i   (cmd_pending_q),
      .table_protect_i (table_protect),
      .status_i        (status_sync),
      .event_i         (event_sync)
  );

  // TABLE LOCK AND COPY
  logic ctrl_fresh;
  logic resend;
  logic table_busy;

  fy_regs_table_cdc u_table_cdc (
      .pclk_i        (pclk_i),
      .prst_ni       (prst_ni),
      .timing_i      (reg_timing),
      .mrw_i         (reg_mrw),
      .hold_i        (ctrl_fresh),
      .protect_o     (table_protect),
      .resend_o      (resend),
      .busy_o        (table_busy),
      .cclk_i        (cclk_i),
      .crst_ni       (crst_ni),
      .table_req_i   (table_req_i),
      .table_sp_i    (table_sp_i),
      .init_done_i   (status_i.init_done),
      .active_sp_i   (status_i.cur_sp),
      .table_valid_o (table_valid_o),
      .table_timing_o(table_timing_o),
      .table_mrw_o   (table_mrw_o)
  );

  // CONFIGURATION COPY
  // The first control copy after an APB reset also withdraws any switch that
  // has not copied its table yet, so it is delivered before commands and tables.
  logic                 ctrl_busy;
  logic                 ctrl_fresh_valid;
  logic [NUM_PORTS-1:0] port_busy;

  fy_regs_cfg_cdc #(
      .WIDTH      ($bits(ctrl_cfg_t)),
      .RESET_VALUE(ctrl_cfg_reset(RT_RESERVE_MIN))
  ) u_ctrl_cdc (
      .src_clk_i    (pclk_i),
      .src_rst_ni   (prst_ni),
      .write_i      (ctrl_write),
      .resend_i     (resend),
      .data_i       (reg_cfg),
      .busy_o       (ctrl_busy),
      .fresh_o      (ctrl_fresh),
      .dst_clk_i    (cclk_i),
      .dst_rst_ni   (crst_ni),
      .data_o       (cfg_o),
      .fresh_valid_o(ctrl_fresh_valid)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_cdc
    // Only the control group carries the APB reset notice.
    /* verilator lint_off PINCONNECTEMPTY */
    fy_regs_cfg_cdc #(
        .WIDTH      ($bits(port_cfg_t)),
        .RESET_VALUE(PORT_CFG_RESET)
    ) u_port_cdc (
        .src_clk_i    (pclk_i),
        .src_rst_ni   (prst_ni),
        .write_i      (port_write[p]),
        .resend_i     (resend),
        .data_i       (reg_port_cfg[p]),
        .busy_o       (port_busy[p]),
        .fresh_o      (),
        .dst_clk_i    (cclk_i),
        .dst_rst_ni   (crst_ni),
        .data_o       (port_cfg_o[p]),
        .fresh_valid_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // PORT COUNTERS AND PORT-CLOCK CONFIGURATION
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_clock
    fy_regs_port_cdc u_port_clock_cdc (
        .pclk_i       (pclk_i),
        .prst_ni      (prst_ni),
        .snapshot_i   (snapshot),
        .clear_i      (snapshot_clear),
        .busy_o       (snapshot_busy[p]),
        .counters_o   (counters[p]),
        .acfg_i       (reg_acfg),
        .acfg_write_i (acfg_write),
        .aclk_i       (aclk_i[p]),
        .arst_ni      (arst_ni[p]),
        .stats_i      (port_stats_i[p]),
        .stats_clear_o(stats_clear_o[p]),
        .acfg_o       (port_acfg_o[p])
    );
  end

  // SOFTWARE COMMAND
  logic    cmd_ready;
  logic    cmd_accept;
  logic    cmd_inflight_q;
  sw_cmd_t cmd_q;
  logic    cmd_valid_cclk;
  sw_cmd_t cmd_cclk;

  assign cmd_accept = cmd_pending_q && !cmd_inflight_q && !ctrl_fresh && cmd_ready;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      cmd_pending_q  <= 1'b0;
      cmd_inflight_q <= 1'b0;
      cmd_q          <= '0;
    end else begin
      if (cmd_write) begin
        cmd_pending_q <= 1'b1;
        cmd_q         <= cmd_word;
      end else if (cmd_inflight_q && cmd_ready) begin
        cmd_pending_q <= 1'b0;
      end
      cmd_inflight_q <= cmd_accept || (cmd_inflight_q && !cmd_ready);
    end
  end

  fy_cdc_handshake #(
      .WIDTH($bits(sw_cmd_t))
  ) u_cmd_handshake (
      .src_clk_i  (pclk_i),
      .src_rst_ni (prst_ni),
      .src_valid_i(cmd_pending_q && !cmd_inflight_q && !ctrl_fresh),
      .src_ready_o(cmd_ready),
      .src_data_i (cmd_q),
      .dst_clk_i  (cclk_i),
      .dst_rst_ni (crst_ni),
      .dst_valid_o(cmd_valid_cclk),
      .dst_data_o (cmd_cclk)
  );

  // A fresh control copy reaches the sequencer as a command with no operation.
  assign sw_cmd_valid_o = cmd_valid_cclk || ctrl_fresh_valid;
  assign sw_cmd_o       = ctrl_fresh_valid ? sw_cmd_t'('0) : cmd_cclk;

  // STATUS COPY
  // The status word is offered on every cycle, so the ready flag is also the
  // accept, and the pclk side needs no valid.
  ctrl_status_t status_sent_q;  // word in flight
  ctrl_status_t status_shown_q;  // last word known to be in pclk
  logic         status_sent_valid_q;
  logic         status_shown_valid_q;
  logic         status_ready;
  logic         status_valid;
  logic         unused_status_valid;

  assign unused_status_valid = status_valid;

  fy_cdc_handshake #(
      .WIDTH($bits(ctrl_status_t))
  ) u_status_handshake (
      .src_clk_i  (cclk_i),
      .src_rst_ni (crst_ni),
      .src_valid_i(1'b1),
      .src_ready_o(status_ready),
      .src_data_i (status_i),
      .dst_clk_i  (pclk_i),
      .dst_rst_ni (prst_ni),
      .dst_valid_o(status_valid),
      .dst_data_o (status_sync)
  );

  // EVENTS
  // Events are collected in cclk and moved as a word, so two close events are
  // never merged into one toggle and a cclk reset raises no false event.
  ctrl_event_t event_q;
  ctrl_event_t event_word;
  logic        event_ready;
  logic        event_accept;
  logic        event_valid_pclk;

  assign event_accept = (|event_q) && event_ready;

  always_ff @(posedge cclk_i or negedge crst_ni) begin
    if (!crst_ni) begin
      event_q <= '0;
    end else if (event_accept) begin
      event_q <= event_i;
    end else begin
      event_q <= event_q | event_i;
    end
  end

  fy_cdc_handshake #(
      .WIDTH($bits(ctrl_event_t))
  ) u_event_handshake (
      .src_clk_i  (cclk_i),
      .src_rst_ni (crst_ni),
      .src_valid_i(|event_q),
      .src_ready_o(event_ready),
      .src_data_i (event_q),
      .dst_clk_i  (pclk_i),
      .dst_rst_ni (prst_ni),
      .dst_valid_o(event_valid_pclk),
      .dst_data_o (event_word)
  );

  assign event_sync = event_valid_pclk ? event_word : '0;

  // DELIVERY TRACKING
  // Ready comes back only after pclk has captured the word in flight, so that
  // word counts as shown from then on.
  ctrl_status_t status_delivered;
  logic         status_delivered_valid;
  logic         event_flight_q;

  always_ff @(posedge cclk_i or negedge crst_ni) begin
    if (!crst_ni) begin
      status_sent_q        <= '0;
      status_shown_q       <= '0;
      status_sent_valid_q  <= 1'b0;
      status_shown_valid_q <= 1'b0;
      event_flight_q       <= 1'b0;
    end else begin
      if (status_ready) begin
        status_sent_q        <= status_i;
        status_shown_q       <= status_sent_q;
        status_sent_valid_q  <= 1'b1;
        status_shown_valid_q <= status_sent_valid_q;
      end
      event_flight_q <= event_accept || (event_flight_q && !event_ready);
    end
  end

  assign status_delivered = status_ready ? status_sent_q : status_shown_q;
  assign status_delivered_valid = status_ready ? status_sent_valid_q : status_shown_valid_q;

  assign status_busy_o = !status_delivered_valid || (status_i != status_delivered)
      || (|event_i) || (|event_q) || event_flight_q;

  // WAKE
  logic wake_q;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      wake_q <= 1'b1;
    end else begin
      wake_q <= ctrl_busy || (|port_busy) || cmd_pending_q || table_busy;
    end
  end

  assign wake_o = wake_q;

  // ASSERTIONS
  `FY_ASSERT(a_cmd_after_fresh, !(cmd_valid_cclk && ctrl_fresh_valid), cclk_i, crst_ni)
  `FY_ASSERT(a_cmd_one_in_flight, cmd_inflight_q |-> !cmd_accept, pclk_i, prst_ni)
  `FY_ASSERT(a_cmd_write_not_pending, cmd_write |-> !cmd_pending_q, pclk_i, prst_ni)
  `FY_ASSERT_KNOWN(a_wake_known, wake_o, pclk_i, prst_ni)
  `FY_ASSERT_KNOWN(a_sw_cmd_valid_known, sw_cmd_valid_o, cclk_i, crst_ni)
  `FY_ASSERT_KNOWN(a_status_busy_known, status_busy_o, cclk_i, crst_ni)
  `FY_ASSERT(a_event_not_busy, (|event_i) || (|event_q) |-> status_busy_o, cclk_i, crst_ni)
  `FY_ASSERT(a_event_accept_flight, event_accept |=> !event_ready && event_flight_q, cclk_i,
             crst_ni)
  `FY_ASSERT(a_status_accept_flight, status_ready |=> !status_ready, cclk_i, crst_ni)
  `FY_ASSERT(a_status_sent_in_link,
             status_sent_valid_q |-> status_sent_q == u_status_handshake.src_data_q, cclk_i,
             crst_ni)

endmodule
