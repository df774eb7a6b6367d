// Initialization, frequency switch and power sequencer for both channels.
module fy_fsw
  import fy_pkg::*;
  import fy_fsw_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Only the fields of the sequencer are read, the rest serve other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_cfg_t                      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // SOFTWARE COMMANDS
    input  logic                           sw_cmd_valid_i,
    input  sw_cmd_t                        sw_cmd_i,
    // TABLE COPY
    output logic                           table_req_o,
    output logic        [        SP_W-1:0] table_sp_o,
    input  logic                           table_valid_i,
    input  timing_t                        table_timing_i,
    input  mrw_table_t                     table_mrw_i,
    // ACTIVE STATE
    output timing_t                        timing_o,
    output logic        [        SP_W-1:0] cur_sp_o,
    output logic                           ctrl_ready_o,
    output logic                           admit_stop_o,
    output logic                           hold_o,
    // CHANNELS
    output logic        [NUM_CHANNELS-1:0] inj_valid_o,
    output phy_cmd_t    [NUM_CHANNELS-1:0] inj_cmd_o,
    input  logic        [NUM_CHANNELS-1:0] inj_ready_i,
    input  logic        [NUM_CHANNELS-1:0] q_empty_i,
    input  logic        [NUM_CHANNELS-1:0] inflight_i,
    input  logic        [NUM_CHANNELS-1:0] banks_idle_i,
    input  logic                           ports_idle_i,
    input  logic                           port_reset_busy_i,
    input  logic                           status_busy_i,         // status or event not yet in pclk
    output logic                           ref_settle_o,
    output logic        [             4:0] ref_level_o,           // two's complement
    output logic                           ref_hold_o,            // refresh only at the limit
    input  logic        [NUM_CHANNELS-1:0] ref_settled_i,
    input  logic        [NUM_CHANNELS-1:0] ref_due_i,
    output logic                           self_refresh_o,
    input  logic        [NUM_CHANNELS-1:0] step_down_i,
    // REAL-TIME PORT
    input  logic                           rt_present_i,
    input  logic                           rt_idle_i,
    input  logic        [             7:0] rt_level_i,
    // CLOCK GENERATOR
    output logic                           clk_req_o,
    output logic        [        SP_W-1:0] clk_sp_o,
    output logic                           clk_stop_o,
    input  logic                           clk_ack_i,
    output logic                           sr_wake_o,             // exit reason in self-refresh
    // PHY
    output logic        [NUM_CHANNELS-1:0] phy_req_o,
    output phy_req_e                       phy_req_type_o,
    output logic        [        SP_W-1:0] phy_req_sp_o,
    input  logic        [NUM_CHANNELS-1:0] phy_ack_i,
    // STATUS
    output logic                           switch_busy_o,
    output logic                           self_refresh_state_o,
    output logic        [NUM_CHANNELS-1:0] power_down_o,
    output logic                           wm_timeout_o,
    output logic                           switch_refused_o,
    output ctrl_event_t                    event_o
);

  `include "fy_assert.svh"

  // REQUESTS
  logic                          cancel;
  logic                          sr_exit;
  logic                          step_go;
  logic                          sw_go;
  logic                          sr_go;
  logic       [        SP_W-1:0] step_target;
  sw_cmd_t                       sw_cmd;
  logic                          step_pending;
  logic                          sw_pending;
  logic                          pending_next;
  logic                          want_action;
  logic                          sw_cmd_refused;
  logic                          step_down_event;

  // SEQUENCER
  logic                          seq_idle;
  logic                          sr_exit_busy;
  logic                          ready;
  logic       [        SP_W-1:0] cur_sp;
  logic       [        SP_W-1:0] cur_sp_next;
  logic       [        SP_W-1:0] target;
  logic                          inject;
  logic       [NUM_CHANNELS-1:0] seq_valid;
  phy_cmd_t                      seq_cmd;
  logic                          budget_start;
  logic                          sr_mode;
  timing_t                       timing;
  timing_t                       next_timing;
  mrw_table_t                    mrw;
  logic                          ref_hold;
  logic                          self_refresh;
  logic                          sre_taken;
  logic                          resume;
  logic                          switch_done_event;
  logic                          init_done_event;
  logic                          refused_event;

  // SETTLE LEVEL
  logic                          budget_done;
  logic                          budget_refused;
  logic       [             4:0] budget_level;

  // POWER-DOWN
  logic       [NUM_CHANNELS-1:0] pd_valid;
  phy_cmd_t   [NUM_CHANNELS-1:0] pd_cmd;
  logic       [NUM_CHANNELS-1:0] pd_active;
  logic       [NUM_CHANNELS-1:0] pd_down;

  fy_fsw_req u_req (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .sw_cmd_valid_i   (sw_cmd_valid_i),
      .sw_cmd_i         (sw_cmd_i),
      .step_down_i      (step_down_i),
      .q_empty_i        (q_empty_i),
      .inflight_i       (inflight_i),
      .ports_idle_i     (ports_idle_i),
      .seq_idle_i       (seq_idle),
      .channels_active_i(&pd_active),
      .ready_i          (ready),
      .sr_mode_i        (sr_mode),
      .sr_exit_busy_i   (sr_exit_busy),
      .cur_sp_i         (cur_sp),
      .cur_sp_next_i    (cur_sp_next),
      .cancel_o         (cancel),
      .sr_exit_o        (sr_exit),
      .step_go_o        (step_go),
      .sw_go_o          (sw_go),
      .sr_go_o          (sr_go),
      .step_target_o    (step_target),
      .sw_cmd_o         (sw_cmd),
      .step_pending_o   (step_pending),
      .sw_pending_o     (sw_pending),
      .pending_next_o   (pending_next),
      .want_action_o    (want_action),
      .sw_cmd_refused_o (sw_cmd_refused),
      .step_down_o      (step_down_event)
  );

  fy_fsw_seq u_seq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .cancel_i           (cancel),
      .sr_exit_i          (sr_exit),
      .step_go_i          (step_go),
      .sw_go_i            (sw_go),
      .sr_go_i            (sr_go),
      .step_target_i      (step_target),
      .sw_cmd_i           (sw_cmd),
      .step_pending_i     (step_pending),
      .sw_pending_i       (sw_pending),
      .pending_next_i     (pending_next),
      .table_req_o        (table_req_o),
      .target_o           (target),
      .table_valid_i      (table_valid_i),
      .table_timing_i     (table_timing_i),
      .table_mrw_i        (table_mrw_i),
      .budget_start_o     (budget_start),
      .sr_mode_o          (sr_mode),
      .next_timing_o      (next_timing),
      .mrw_o              (mrw),
      .budget_done_i      (budget_done),
      .budget_refused_i   (budget_refused),
      .timing_o           (timing),
      .cur_sp_o           (cur_sp),
      .cur_sp_next_o      (cur_sp_next),
      .ready_o            (ready),
      .admit_stop_o       (admit_stop_o),
      .hold_o             (hold_o),
      .idle_o             (seq_idle),
      .sr_exit_busy_o     (sr_exit_busy),
      .inject_o           (inject),
      .inj_valid_o        (seq_valid),
      .inj_cmd_o          (seq_cmd),
      .inj_ready_i        (inj_ready_i),
      .q_empty_i          (q_empty_i),
      .inflight_i         (inflight_i),
      .ports_idle_i       (ports_idle_i),
      .port_reset_busy_i  (port_reset_busy_i),
      .status_busy_i      (status_busy_i),
      .ref_settle_o       (ref_settle_o),
      .ref_hold_o         (ref_hold),
      .ref_settled_i      (ref_settled_i),
      .self_refresh_o     (self_refresh),
      .sre_taken_o        (sre_taken),
      .resume_o           (resume),
      .rt_present_i       (rt_present_i),
      .rt_idle_i          (rt_idle_i),
      .rt_level_i         (rt_level_i),
      .clk_req_o          (clk_req_o),
      .clk_stop_o         (clk_stop_o),
      .clk_ack_i          (clk_ack_i),
      .sr_wake_o          (sr_wake_o),
      .phy_req_o          (phy_req_o),
      .phy_req_type_o     (phy_req_type_o),
      .phy_ack_i          (phy_ack_i),
      .busy_o             (switch_busy_o),
      .wm_timeout_o       (wm_timeout_o),
      .switch_refused_o   (switch_refused_o),
      .switch_done_event_o(switch_done_event),
      .init_done_event_o  (init_done_event),
      .refused_event_o    (refused_event)
  );

  fy_fsw_budget u_budget (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (budget_start),
      .self_refresh_i   (sr_mode),
      .timing_now_i     (timing),
      .timing_next_i    (sr_mode ? timing : next_timing),
      .mrw_i            (mrw),
      .settle_i         (cfg_i.ref_settle),
      .hold_i           (ref_hold),
      .in_self_refresh_i(self_refresh),
      .sre_taken_i      (sre_taken),
      .resume_i         (resume),
      .done_o           (budget_done),
      .level_o          (budget_level),
      .refused_o        (budget_refused)
  );

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_pd
    fy_fsw_pd u_pd (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .enable_i      (seq_idle),
        .leave_i       (want_action),
        .idle_i        (q_empty_i[c] && !inflight_i[c] && ports_idle_i),
        .banks_closed_i(banks_idle_i[c]),
        .ref_due_i     (ref_due_i[c]),
        .pd_idle_i     (cfg_i.pd_idle),
        .inj_valid_o   (pd_valid[c]),
        .inj_cmd_o     (pd_cmd[c]),
        .inj_ready_i   (inj_ready_i[c] && !inject),
        .down_o        (pd_down[c]),
        .active_o      (pd_active[c])
    );
  end

  // EVENTS
  ctrl_event_t event_q;
  ctrl_event_t event_d;

  always_comb begin
    event_d                = '0;
    event_d.switch_done    = switch_done_event;
    event_d.init_done      = init_done_event;
    event_d.sw_cmd_refused = sw_cmd_refused;
    event_d.step_down      = step_down_event;
    event_d.switch_refused = refused_event;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  // OUTPUTS
  assign table_sp_o           = target;
  assign timing_o             = timing;
  assign cur_sp_o             = cur_sp;
  assign ctrl_ready_o         = ready;
  assign inj_valid_o          = inject ? seq_valid : pd_valid;
  assign inj_cmd_o            = inject ? {NUM_CHANNELS{seq_cmd}} : pd_cmd;
  assign ref_level_o          = budget_level;
  assign ref_hold_o           = ref_hold;
  assign self_refresh_o       = self_refresh;
  assign clk_sp_o             = target;
  assign phy_req_sp_o         = target;
  assign self_refresh_state_o = self_refresh;
  assign power_down_o         = pd_down;
  assign event_o              = event_q;

  // ASSERTIONS
  `FY_ASSERT(a_inject_one_source, !(inject && (|pd_valid)), clk_i, rst_ni)
  `FY_ASSERT(a_ready_with_valid, (inj_ready_i & ~inj_valid_o) == '0, clk_i, rst_ni)
  `FY_ASSERT(a_pd_only_idle, !(&pd_active) |-> seq_idle, clk_i, rst_ni)
  `FY_ASSERT(a_step_event, (|step_down_i) |=> event_o.step_down, clk_i, rst_ni)
  `FY_ASSERT(a_refused_event_status, event_o.switch_refused |-> switch_refused_o, clk_i, rst_ni)
  `FY_ASSERT(a_refused_no_done, !(event_o.switch_refused && event_o.switch_done), clk_i, rst_ni)

endmodule
