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
    output ctrl_event_t                    event_o
);

  `include "fy_assert.svh"

  localparam int unsigned COUNT_W = 24;

  // HANDSHAKES
  logic phy_raise;
  logic phy_lower;
  logic phy_acked;
  logic phy_released;
  logic clk_raise;
  logic clk_lower;
  logic clk_acked;
  logic clk_released;

  fy_fsw_hs #(
      .WIDTH(NUM_CHANNELS)
  ) u_phy_hs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .raise_i   (phy_raise),
      .lower_i   (phy_lower),
      .ack_i     (phy_ack_i),
      .req_o     (phy_req_o),
      .acked_o   (phy_acked),
      .released_o(phy_released)
  );

  fy_fsw_hs #(
      .WIDTH(1)
  ) u_clk_hs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .raise_i   (clk_raise),
      .lower_i   (clk_lower),
      .ack_i     (clk_ack_i),
      .req_o     (clk_req_o),
      .acked_o   (clk_acked),
      .released_o(clk_released)
  );

  // SEQUENCER STATE
  fsw_state_e                     state_q;
  fsw_state_e                     state_d;
  logic                           init_q;
  logic                           init_d;
  mrw_phase_e                     phase_q;
  mrw_phase_e                     phase_d;
  logic        [        SP_W-1:0] target_q;
  logic        [        SP_W-1:0] target_d;
  timing_t                        next_timing_q;
  timing_t                        next_timing_d;
  mrw_table_t                     mrw_q;
  mrw_table_t                     mrw_d;
  timing_t                        timing_q;
  timing_t                        timing_d;
  logic        [        SP_W-1:0] cur_sp_q;
  logic        [        SP_W-1:0] cur_sp_d;
  logic                           ready_q;
  logic                           ready_d;
  logic                           admit_stop_q;
  logic                           admit_stop_d;
  logic                           hold_q;
  logic                           hold_d;
  logic                           table_req_q;
  logic                           table_req_d;
  logic                           ref_settle_q;
  logic                           ref_settle_d;
  logic                           ref_hold_q;
  logic                           ref_hold_d;
  logic                           budget_start_q;
  logic                           budget_start_d;
  logic                           self_refresh_q;
  logic                           self_refresh_d;
  logic                           busy_q;
  logic                           busy_d;
  logic                           wm_timeout_q;
  logic                           wm_timeout_d;
  logic        [NUM_CHANNELS-1:0] inj_done_q;
  logic        [NUM_CHANNELS-1:0] inj_done_d;
  logic        [   MRW_IDX_W-1:0] mrw_index_q;
  logic        [   MRW_IDX_W-1:0] mrw_index_d;
  logic        [     COUNT_W-1:0] count_q;
  logic        [     COUNT_W-1:0] count_d;
  phy_req_e                       phy_type_q;
  phy_req_e                       phy_type_d;
  logic                           sr_mode_q;  // sequence is a self-refresh entry
  logic                           sr_mode_d;
  logic                           stop_q;  // clock stop request
  logic                           stop_d;
  logic                           sr_exit_q;
  logic                           sr_exit_d;
  logic        [            23:0] sr_count_q;
  logic        [            23:0] sr_count_d;

  // REQUEST SOURCES
  logic                           sw_valid_q;
  logic                           sw_valid_d;
  sw_cmd_t                        sw_q;
  sw_cmd_t                        sw_d;
  logic                           step_q;
  logic                           step_d;
  logic        [        SP_W-1:0] step_sp_q;  // one below the set point of the request
  logic        [        SP_W-1:0] step_sp_d;
  ctrl_event_t                    event_q;
  ctrl_event_t                    event_d;

  // INJECTION
  logic                           inject_state;
  logic        [NUM_CHANNELS-1:0] inj_valid;
  logic                           inj_all;
  phy_cmd_t                       inj_cmd;

  assign inject_state = (state_q == S_PREAB) || (state_q == S_MRW) || (state_q == S_SRE)
      || (state_q == S_SRX) || (state_q == S_REFAB);
  assign inj_valid = {NUM_CHANNELS{inject_state}} & ~inj_done_q;
  assign inj_all = &(inj_done_q | (inj_ready_i & inj_valid));

  // POWER-DOWN
  logic     [NUM_CHANNELS-1:0] pd_valid;
  phy_cmd_t [NUM_CHANNELS-1:0] pd_cmd;
  logic     [NUM_CHANNELS-1:0] pd_active;
  logic     [NUM_CHANNELS-1:0] pd_down;
  logic                        pd_enable;
  logic                        pd_leave;
  logic                        want_action;

  assign pd_enable = (state_q == S_IDLE);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_pd
    fy_fsw_pd u_pd (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .enable_i      (pd_enable),
        .leave_i       (pd_leave),
        .idle_i        (q_empty_i[c] && !inflight_i[c] && ports_idle_i),
        .banks_closed_i(banks_idle_i[c]),
        .ref_due_i     (ref_due_i[c]),
        .pd_idle_i     (cfg_i.pd_idle),
        .inj_valid_o   (pd_valid[c]),
        .inj_cmd_o     (pd_cmd[c]),
        .inj_ready_i   (inj_ready_i[c] && !inject_state),
        .down_o        (pd_down[c]),
        .active_o      (pd_active[c])
    );
  end

  always_comb begin
    inj_cmd = '0;
    unique case (state_q)
      S_PREAB: inj_cmd.cmd = CMD_PREAB;
      S_MRW: begin
        inj_cmd.cmd     = CMD_MRW;
        inj_cmd.mr_addr = mrw_q[mrw_index_q].addr;
        inj_cmd.mr_data = mrw_q[mrw_index_q].data;
      end
      S_SRE:   inj_cmd.cmd = CMD_SRE;
      S_SRX:   inj_cmd.cmd = CMD_SRX;
      S_REFAB: inj_cmd.cmd = CMD_REFAB;
      default: inj_cmd.cmd = CMD_NOP;
    endcase
  end

  // MRW ENTRY SEARCH
  // The next entry of the phase at or after the start index, so invalid
  // entries cost no cycle.
  mrw_phase_e                 search_phase;
  logic       [  MRW_IDX_W:0] search_start;
  logic                       search_found;
  logic       [MRW_IDX_W-1:0] search_index;

  always_comb begin
    search_phase = phase_q;
    search_start = '0;
    unique case (state_q)
      S_PREAB: search_phase = PHASE_BEFORE;
      S_SRX: search_phase = PHASE_AFTER;
      S_PHY_DROP: search_phase = init_q ? PHASE_INIT : PHASE_AFTER;
      S_MRW, S_MRW_WAIT: search_start = {1'b0, mrw_index_q} + 1'b1;
      default: search_phase = phase_q;
    endcase
  end

  always_comb begin
    search_found = 1'b0;
    search_index = '0;
    for (int i = MRW_ENTRIES - 1; i >= 0; i--) begin
      if ((MRW_IDX_W + 1)'(i) >= search_start && mrw_q[i].valid
          && ((search_phase == PHASE_INIT) || (mrw_q[i].after == (search_phase == PHASE_AFTER))))
      begin
        search_found = 1'b1;
        search_index = MRW_IDX_W'(i);
      end
    end
  end

  // SETTLE LEVEL
  logic        budget_done;
  logic [ 4:0] budget_level;
  logic [15:0] budget_before;
  logic [15:0] budget_after;

  fy_fsw_budget u_budget (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (budget_start_q),
      .self_refresh_i(sr_mode_q),
      .timing_now_i  (timing_q),
      .timing_next_i (sr_mode_q ? timing_q : next_timing_q),
      .mrw_i         (mrw_q),
      .settle_i      (cfg_i.ref_settle),
      .done_o        (budget_done),
      .level_o       (budget_level),
      .before_sum_o  (budget_before),
      .after_sum_o   (budget_after)
  );

  // COMMAND SELECTION
  logic [SP_W-1:0] step_target;
  logic            step_go;
  logic            step_reached;
  logic            sw_go;
  logic            sr_go;
  logic            cancel;
  logic            idle_all;

  assign step_target = cur_sp_q + 1'b1;
  assign cancel = sw_cmd_valid_i && (sw_cmd_i.op == SW_NONE);
  assign idle_all = (&q_empty_i) && !(|inflight_i) && ports_idle_i;
  assign want_action = (step_q && !step_reached) || sw_valid_q
      || ((cfg_i.sr_idle != '0) && (sr_count_q >= cfg_i.sr_idle));
  assign pd_leave = want_action;

  // A step-down goes ahead of a software switch to a higher rate. A software
  // switch to its rate or lower is served instead and makes the step-down
  // moot, and so does a switch that reached its rate while it waited.
  // Channels leave power-down before any sequence starts.
  assign step_reached = cur_sp_q >= step_sp_q;

  always_comb begin
    step_go = 1'b0;
    sw_go   = 1'b0;
    sr_go   = 1'b0;
    if ((state_q == S_IDLE) && (&pd_active)) begin
      if (step_q && !(sw_valid_q && (sw_q.op == SW_SWITCH) && (sw_q.sp >= step_target))) begin
        step_go = !step_reached;
      end else if (sw_valid_q) begin
        sw_go = 1'b1;
      end else if (want_action) begin
        sr_go = 1'b1;
      end
    end
  end

  // SEQUENCER
  logic resume;
  logic mrw_next;
  logic mrw_done;
  logic quiet;
  logic sr_leave;
  logic stop_held;

  assign quiet = (count_q >= COUNT_W'(QUIET_SETTLE)) && !(|inflight_i) && (hold_q || (&q_empty_i));
  assign sr_leave = sr_exit_q || !ports_idle_i || step_q || sw_valid_q;
  assign stop_held = port_reset_busy_i || status_busy_i;

  always_comb begin
    state_d        = state_q;
    init_d         = init_q;
    phase_d        = phase_q;
    target_d       = target_q;
    next_timing_d  = next_timing_q;
    mrw_d          = mrw_q;
    timing_d       = timing_q;
    cur_sp_d       = cur_sp_q;
    ready_d        = ready_q;
    admit_stop_d   = admit_stop_q;
    hold_d         = hold_q;
    table_req_d    = table_req_q;
    ref_settle_d   = ref_settle_q;
    ref_hold_d     = ref_hold_q;
    budget_start_d = 1'b0;
    self_refresh_d = self_refresh_q;
    busy_d         = busy_q;
    wm_timeout_d   = wm_timeout_q;
    mrw_index_d    = mrw_index_q;
    count_d        = count_q + 1'b1;
    phy_type_d     = phy_type_q;
    sr_mode_d      = sr_mode_q;
    stop_d         = stop_q;
    sr_exit_d      = sr_exit_q;
    sr_count_d     = '0;
    inj_done_d     = inj_done_q | (inj_ready_i & inj_valid);
    sw_valid_d     = sw_valid_q;
    sw_d           = sw_q;
    step_d         = step_q;
    step_sp_d      = step_sp_q;
    event_d        = '0;
    phy_raise      = 1'b0;
    phy_lower      = 1'b0;
    clk_raise      = 1'b0;
    clk_lower      = 1'b0;
    resume         = 1'b0;
    mrw_next       = 1'b0;
    mrw_done       = 1'b0;

    unique case (state_q)
      // A reset may cut a handshake short, so the request data changes only
      // once both acknowledges from before the reset are down.
      S_INIT_WAIT: begin
        if (cfg_i.init_en && phy_released && clk_released) begin
          init_d      = 1'b1;
          target_d    = cfg_i.boot_sp;
          table_req_d = 1'b1;
          state_d     = S_TABLE;
        end
      end

      S_TABLE: begin
        if (cancel) begin
          table_req_d = 1'b0;
          busy_d      = 1'b0;
          state_d     = init_q ? S_INIT_WAIT : S_IDLE;
        end else if (table_valid_i) begin
          next_timing_d  = table_timing_i;
          mrw_d          = table_mrw_i;
          count_d        = '0;
          budget_start_d = !init_q;
          if (init_q) begin
            phy_type_d = PHY_REQ_INIT;
            state_d    = S_PHY_RAISE;
          end else if (rt_present_i) begin
            wm_timeout_d = 1'b0;
            state_d      = S_RT_WAIT;
          end else begin
            admit_stop_d = 1'b1;
            hold_d       = !cfg_i.drain_mode;
            state_d      = S_QUIET;
          end
        end
      end

      S_RT_WAIT: begin
        if ((rt_level_i >= cfg_i.rt_watermark) || rt_idle_i
            || (count_q >= COUNT_W'(cfg_i.rt_timeout))) begin
          wm_timeout_d = !((rt_level_i >= cfg_i.rt_watermark) || rt_idle_i);
          admit_stop_d = 1'b1;
          hold_d       = !cfg_i.drain_mode;
          count_d      = '0;
          state_d      = S_QUIET;
        end
      end

      S_QUIET: begin
        if (quiet && budget_done) begin
          ref_settle_d = 1'b1;
          state_d      = S_SETTLE;
        end
      end

      S_SETTLE: begin
        if (&ref_settled_i) begin
          ref_settle_d = 1'b0;
          ref_hold_d   = 1'b1;
          state_d      = S_PREAB;
        end
      end

      S_PREAB: begin
        if (inj_all) begin
          phase_d  = PHASE_BEFORE;
          mrw_next = search_found && !sr_mode_q;
          mrw_done = !search_found || sr_mode_q;
        end
      end

      S_MRW: begin
        if (inj_all) begin
          if (mrw_q[mrw_index_q].delay != '0) begin
            count_d = COUNT_W'(mrw_q[mrw_index_q].delay);
            state_d = S_MRW_WAIT;
          end else begin
            mrw_next = search_found;
            mrw_done = !search_found;
          end
        end
      end

      S_MRW_WAIT: begin
        count_d = count_q - 1'b1;
        if (count_q <= COUNT_W'(1)) begin
          mrw_next = search_found;
          mrw_done = !search_found;
        end
      end

      S_SRE: begin
        if (inj_all) begin
          self_refresh_d = 1'b1;
          // The request rises a cycle later, because the SRE leaves the
          // scheduler one cycle after its ready and the PHY takes no command
          // during the handshake.
          if (sr_mode_q) begin
            state_d = S_SR_STOP;
          end else begin
            state_d = S_PHY_RAISE;
          end
        end
      end

      // The clock generator may stop cclk after its acknowledge and runs it
      // again while wake_o is high, so the request is lowered at once.
      // STATUS and pending events must reach pclk before the stop, because
      // their copies need cclk edges. While a port reset or the status copy
      // holds the stop back, an exit reason ends the wait, since the stop
      // handshake may not start for a long time.
      S_SR_STOP: begin
        if (!clk_req_o && stop_held && sr_leave) begin
          sr_exit_d = 1'b0;
          state_d   = S_SRX;
        end else if (!clk_req_o && clk_released && !stop_held) begin
          clk_raise = 1'b1;
          stop_d    = 1'b1;
        end else if (clk_req_o && clk_acked) begin
          clk_lower = 1'b1;
          state_d   = S_SR_WAKE;
        end
      end

      S_SR_WAKE: begin
        if (clk_released) begin
          stop_d  = 1'b0;
          state_d = S_SR_IDLE;
        end
      end

      // A port reset restarts cclk through wake_o. The device stays in
      // self-refresh until the handshake of that port is over, and the clock
      // may then stop again.
      S_SR_IDLE: begin
        if (sr_leave) begin
          sr_exit_d = 1'b0;
          state_d   = S_SRX;
        end else if (!port_reset_busy_i) begin
          state_d = S_SR_STOP;
        end
      end

      S_PHY_RAISE: begin
        if (phy_released) begin
          phy_raise = 1'b1;
          state_d   = S_PHY_ACK;
        end
      end

      S_PHY_ACK: begin
        if (phy_acked) begin
          clk_raise = clk_released;
          state_d   = clk_released ? S_CLK_ACK : S_CLK_RAISE;
        end
      end

      S_CLK_RAISE: begin
        if (clk_released) begin
          clk_raise = 1'b1;
          state_d   = S_CLK_ACK;
        end
      end

      // The new table is active from the cycle after the clock acknowledge,
      // while the device is still in self-refresh.
      S_CLK_ACK: begin
        if (clk_acked) begin
          timing_d  = next_timing_q;
          cur_sp_d  = target_q;
          clk_lower = 1'b1;
          state_d   = S_CLK_DROP;
        end
      end

      S_CLK_DROP: begin
        if (clk_released) begin
          phy_lower = 1'b1;
          state_d   = S_PHY_DROP;
        end
      end

      S_PHY_DROP: begin
        if (phy_released) begin
          if (init_q) begin
            phase_d  = PHASE_INIT;
            mrw_next = search_found;
            mrw_done = !search_found;
          end else begin
            state_d = S_SRX;
          end
        end
      end

      S_SRX: begin
        if (inj_all) begin
          self_refresh_d = 1'b0;
          if (sr_mode_q) begin
            sr_mode_d    = 1'b0;
            sr_exit_d    = 1'b0;
            admit_stop_d = 1'b0;
            state_d      = S_IDLE;
          end else begin
            phase_d  = PHASE_AFTER;
            mrw_next = search_found;
            mrw_done = !search_found;
          end
        end
      end

      S_REFAB: begin
        if (inj_all) begin
          init_d            = 1'b0;
          ready_d           = 1'b1;
          admit_stop_d      = 1'b0;
          table_req_d       = 1'b0;
          event_d.init_done = 1'b1;
          state_d           = S_IDLE;
        end
      end

      S_IDLE: begin
        if (idle_all && (sr_count_q < cfg_i.sr_idle)) begin
          sr_count_d = sr_count_q + 1'b1;
        end else if (idle_all) begin
          sr_count_d = sr_count_q;
        end
        if (step_q && (step_reached || sw_go)) begin
          step_d = 1'b0;
        end
        if (sr_go || (sw_go && (sw_q.op == SW_SR_ENTER))) begin
          sw_valid_d     = sw_go ? 1'b0 : sw_valid_q;
          sr_mode_d      = 1'b1;
          budget_start_d = 1'b1;
          target_d       = cur_sp_q;
          admit_stop_d   = 1'b1;
          hold_d         = 1'b0;
          state_d        = S_QUIET;
        end else if (step_go || sw_go) begin
          target_d = step_go ? step_target : sw_q.sp;
          if (step_go) begin
            step_d = 1'b0;
          end else begin
            sw_valid_d = 1'b0;
          end
          if (!step_go && (sw_q.sp == cur_sp_q)) begin
            event_d.switch_done = 1'b1;
          end else begin
            busy_d      = 1'b1;
            table_req_d = 1'b1;
            phy_type_d  = PHY_REQ_FREQ;
            state_d     = S_TABLE;
          end
        end
      end

      default: state_d = state_q;
    endcase

    // Next MRW entry, or the step after the phase
    if (mrw_next) begin
      mrw_index_d = search_index;
      state_d     = S_MRW;
    end
    if (mrw_done) begin
      unique case (phase_d)
        PHASE_INIT: state_d = S_REFAB;
        PHASE_BEFORE: state_d = S_SRE;
        default: resume = 1'b1;
      endcase
    end

    if (resume) begin
      admit_stop_d        = 1'b0;
      hold_d              = 1'b0;
      table_req_d         = 1'b0;
      busy_d              = 1'b0;
      event_d.switch_done = 1'b1;
      state_d             = S_IDLE;
    end

    if (state_d == S_IDLE) begin
      ref_hold_d = 1'b0;
    end

    // A new step starts with no channel done.
    if ((state_d != state_q) || (mrw_index_d != mrw_index_q)) begin
      inj_done_d = '0;
    end
    if (state_d != state_q && state_d != S_MRW_WAIT) begin
      count_d = '0;
    end

    // Software commands and step-down requests
    if (cancel) begin
      sw_valid_d = 1'b0;
      step_d     = 1'b0;
    end else if (sw_cmd_valid_i && (sw_cmd_i.op == SW_SR_EXIT)) begin
      if (sr_mode_q && (state_q != S_SRX)) begin
        sr_exit_d = 1'b1;
      end else begin
        event_d.sw_cmd_refused = 1'b1;
      end
    end else if (sw_cmd_valid_i) begin
      if (!ready_q || (sw_valid_q && !sw_go) || (sr_mode_q && (sw_cmd_i.op == SW_SR_ENTER))
          || ((sw_cmd_i.op == SW_SWITCH) && (sw_cmd_i.sp >= SP_W'(NUM_SP)))) begin
        event_d.sw_cmd_refused = 1'b1;
      end else begin
        sw_valid_d = 1'b1;
        sw_d       = sw_cmd_i;
      end
    end
    if (ready_q && cfg_i.auto_step_down && (|step_down_i) && (cur_sp_q != SP2)) begin
      step_d    = 1'b1;
      step_sp_d = cur_sp_q + 1'b1;
    end
    if (cur_sp_d == SP2) begin
      step_d = 1'b0;
    end
    event_d.step_down = |step_down_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= S_INIT_WAIT;
      init_q         <= 1'b0;
      phase_q        <= PHASE_INIT;
      target_q       <= SP0;
      next_timing_q  <= '1;
      mrw_q          <= '0;
      // All-ones timing until the boot table is loaded, so any command that
      // slipped through before initialization would wait the longest time.
      timing_q       <= '1;
      cur_sp_q       <= SP0;
      ready_q        <= 1'b0;
      admit_stop_q   <= 1'b1;
      hold_q         <= 1'b0;
      table_req_q    <= 1'b0;
      ref_settle_q   <= 1'b0;
      ref_hold_q     <= 1'b0;
      budget_start_q <= 1'b0;
      self_refresh_q <= 1'b0;
      busy_q         <= 1'b0;
      wm_timeout_q   <= 1'b0;
      inj_done_q     <= '0;
      mrw_index_q    <= '0;
      count_q        <= '0;
      phy_type_q     <= PHY_REQ_INIT;
      sr_mode_q      <= 1'b0;
      stop_q         <= 1'b0;
      sr_exit_q      <= 1'b0;
      sr_count_q     <= '0;
      sw_valid_q     <= 1'b0;
      sw_q           <= '0;
      step_q         <= 1'b0;
      step_sp_q      <= SP0;
      event_q        <= '0;
    end else begin
      state_q        <= state_d;
      init_q         <= init_d;
      phase_q        <= phase_d;
      target_q       <= target_d;
      next_timing_q  <= next_timing_d;
      mrw_q          <= mrw_d;
      timing_q       <= timing_d;
      cur_sp_q       <= cur_sp_d;
      ready_q        <= ready_d;
      admit_stop_q   <= admit_stop_d;
      hold_q         <= hold_d;
      table_req_q    <= table_req_d;
      ref_settle_q   <= ref_settle_d;
      ref_hold_q     <= ref_hold_d;
      budget_start_q <= budget_start_d;
      self_refresh_q <= self_refresh_d;
      busy_q         <= busy_d;
      wm_timeout_q   <= wm_timeout_d;
      inj_done_q     <= inj_done_d;
      mrw_index_q    <= mrw_index_d;
      count_q        <= count_d;
      phy_type_q     <= phy_type_d;
      sr_mode_q      <= sr_mode_d;
      stop_q         <= stop_d;
      sr_exit_q      <= sr_exit_d;
      sr_count_q     <= sr_count_d;
      sw_valid_q     <= sw_valid_d;
      sw_q           <= sw_d;
      step_q         <= step_d;
      step_sp_q      <= step_sp_d;
      event_q        <= event_d;
    end
  end

  // OUTPUTS
  assign table_req_o          = table_req_q;
  assign table_sp_o           = target_q;
  assign timing_o             = timing_q;
  assign cur_sp_o             = cur_sp_q;
  assign ctrl_ready_o         = ready_q;
  assign admit_stop_o         = admit_stop_q;
  assign hold_o               = hold_q;
  assign inj_valid_o          = inject_state ? inj_valid : pd_valid;
  assign inj_cmd_o            = inject_state ? {NUM_CHANNELS{inj_cmd}} : pd_cmd;
  assign ref_settle_o         = ref_settle_q;
  assign ref_level_o          = budget_level;
  assign ref_hold_o           = ref_hold_q;
  assign self_refresh_o       = self_refresh_q;
  assign clk_sp_o             = target_q;
  assign clk_stop_o           = stop_q;
  assign phy_req_type_o       = phy_type_q;
  assign phy_req_sp_o         = target_q;
  assign switch_busy_o        = busy_q;
  assign self_refresh_state_o = self_refresh_q;
  assign power_down_o         = pd_down;
  assign wm_timeout_o         = wm_timeout_q;
  assign event_o              = event_q;

  // HOLD WINDOW LENGTH
  // Cycles counted in refresh intervals between the settle and admission,
  // kept for the check that the settle level covers them.
  logic [15:0] hold_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_cycles_q <= '0;
    end else if (!ref_hold_q || self_refresh_q) begin
      hold_cycles_q <= '0;
    end else if (hold_cycles_q != '1) begin
      hold_cycles_q <= hold_cycles_q + 1'b1;
    end
  end

  // ASSERTIONS
  `FY_ASSERT(a_settle_after_budget, (state_q == S_SETTLE) |-> budget_done, clk_i, rst_ni)
  `FY_ASSERT(a_before_within_budget,
             (state_q == S_SRE) && inj_all |-> 17'(hold_cycles_q) + 17'd2 <= 17'(budget_before),
             clk_i, rst_ni)
  `FY_ASSERT(a_after_within_budget, resume |-> 17'(hold_cycles_q) + 17'd2 <= 17'(budget_after),
             clk_i, rst_ni)
  `FY_ASSERT(a_hold_not_settle, !(ref_hold_o && ref_settle_o), clk_i, rst_ni)
  `FY_ASSERT(a_table_sp_stable, table_req_o && $past(table_req_o) |-> $stable(table_sp_o), clk_i,
             rst_ni)
  `FY_ASSERT(a_clk_data_stable, clk_req_o || !clk_released |-> $stable(clk_sp_o), clk_i, rst_ni)
  `FY_ASSERT(a_phy_data_stable, (|phy_req_o) || !phy_released |-> $stable(phy_req_sp_o) && $stable
                                (phy_req_type_o), clk_i, rst_ni)
  `FY_ASSERT(a_timing_in_self_refresh,
             $changed(timing_o) |-> $past(self_refresh_q) || $past(init_q), clk_i, rst_ni)
  `FY_ASSERT(a_inject_command, inject_state |-> inj_cmd.cmd != CMD_NOP, clk_i, rst_ni)
  `FY_ASSERT(a_inject_one_source, !(inject_state && (|pd_valid)), clk_i, rst_ni)
  `FY_ASSERT(a_ready_with_valid, (inj_ready_i & ~inj_valid_o) == '0, clk_i, rst_ni)
  `FY_ASSERT(a_hold_in_switch, hold_o |-> admit_stop_o && busy_q, clk_i, rst_ni)
  `FY_ASSERT(a_pd_only_idle, !(&pd_active) |-> state_q == S_IDLE, clk_i, rst_ni)
  `FY_ASSERT(a_stop_in_self_refresh, clk_stop_o |-> self_refresh_q, clk_i, rst_ni)
  `FY_ASSERT(a_step_above_floor, step_q |-> cur_sp_q != SP2, clk_i, rst_ni)
  `FY_ASSERT(a_step_one_down, step_go |-> cur_sp_q < step_sp_q, clk_i, rst_ni)
  `FY_ASSERT(a_step_event, (|step_down_i) |=> event_o.step_down, clk_i, rst_ni)
  `FY_ASSERT(a_no_stop_port_reset, clk_raise && (state_q == S_SR_STOP) |-> !port_reset_busy_i,
             clk_i, rst_ni)
  `FY_ASSERT(a_no_stop_status_busy, clk_raise && (state_q == S_SR_STOP) |-> !status_busy_i, clk_i,
             rst_ni)
  `FY_ASSERT(a_stop_held_no_request,
             (state_q == S_SR_STOP) && !clk_req_o && status_busy_i |=> !clk_req_o, clk_i, rst_ni)
  `FY_ASSERT(a_port_reset_in_sr,
             (state_q == S_SR_IDLE) && port_reset_busy_i && !sr_leave |=> state_q == S_SR_IDLE,
             clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)

endmodule
