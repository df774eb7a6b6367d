// Initialization, switch and self-refresh sequences of both channels.
module fy_fsw_seq
  import fy_pkg::*;
  import fy_fsw_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Only the fields of the sequencer are read, the rest serve other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_cfg_t                     cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // REQUESTS
    input  logic                          cancel_i,
    input  logic                          sr_exit_i,
    input  logic                          step_go_i,
    input  logic                          sw_go_i,
    input  logic                          sr_go_i,
    input  logic       [        SP_W-1:0] step_target_i,
    input  sw_cmd_t                       sw_cmd_i,
    input  logic                          step_pending_i,
    input  logic                          sw_pending_i,
    input  logic                          pending_next_i,       // switch or step-down next cycle
    // TABLE COPY
    output logic                          table_req_o,
    output logic       [        SP_W-1:0] target_o,
    input  logic                          table_valid_i,
    input  timing_t                       table_timing_i,
    input  mrw_table_t                    table_mrw_i,
    // SETTLE LEVEL
    output logic                          budget_start_o,
    output logic                          sr_mode_o,
    output timing_t                       next_timing_o,
    output mrw_table_t                    mrw_o,
    input  logic                          budget_done_i,
    input  logic                          budget_refused_i,
    // ACTIVE STATE
    output timing_t                       timing_o,
    output logic       [        SP_W-1:0] cur_sp_o,
    output logic       [        SP_W-1:0] cur_sp_next_o,
    output logic                          ready_o,
    output logic                          admit_stop_o,
    output logic                          hold_o,
    output logic                          idle_o,
    output logic                          sr_exit_busy_o,
    // CHANNELS
    output logic                          inject_o,
    output logic       [NUM_CHANNELS-1:0] inj_valid_o,
    output phy_cmd_t                      inj_cmd_o,
    input  logic       [NUM_CHANNELS-1:0] inj_ready_i,
    input  logic       [NUM_CHANNELS-1:0] q_empty_i,
    input  logic       [NUM_CHANNELS-1:0] inflight_i,
    input  logic                          ports_idle_i,
    input  logic                          port_reset_busy_i,
    input  logic                          status_busy_i,
    output logic                          ref_settle_o,
    output logic                          ref_hold_o,
    input  logic       [NUM_CHANNELS-1:0] ref_settled_i,
    output logic                          self_refresh_o,
    output logic                          sre_taken_o,
    output logic                          resume_o,
    // REAL-TIME PORT
    input  logic                          rt_present_i,
    input  logic                          rt_idle_i,
    input  logic       [             7:0] rt_level_i,
    // CLOCK GENERATOR
    output logic                          clk_req_o,
    output logic                          clk_stop_o,
    input  logic                          clk_ack_i,
    output logic                          sr_wake_o,
    // PHY
    output logic       [NUM_CHANNELS-1:0] phy_req_o,
    output phy_req_e                      phy_req_type_o,
    input  logic       [NUM_CHANNELS-1:0] phy_ack_i,
    // STATUS
    output logic                          busy_o,
    output logic                          wm_timeout_o,
    output logic                          switch_refused_o,
    output logic                          switch_done_event_o,
    output logic                          init_done_event_o,
    output logic                          refused_event_o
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
  fsw_state_e                    state_q;
  fsw_state_e                    state_d;
  logic                          init_q;
  logic                          init_d;
  mrw_phase_e                    phase_q;
  mrw_phase_e                    phase_d;
  logic       [        SP_W-1:0] target_q;
  logic       [        SP_W-1:0] target_d;
  timing_t                       next_timing_q;
  timing_t                       next_timing_d;
  mrw_table_t                    mrw_q;
  mrw_table_t                    mrw_d;
  timing_t                       timing_q;
  timing_t                       timing_d;
  logic       [        SP_W-1:0] cur_sp_q;
  logic       [        SP_W-1:0] cur_sp_d;
  logic                          ready_q;
  logic                          ready_d;
  logic                          admit_stop_q;
  logic                          admit_stop_d;
  logic                          hold_q;
  logic                          hold_d;
  logic                          table_req_q;
  logic                          table_req_d;
  logic                          ref_settle_q;
  logic                          ref_settle_d;
  logic                          ref_hold_q;
  logic                          ref_hold_d;
  logic                          budget_start_q;
  logic                          budget_start_d;
  logic                          self_refresh_q;
  logic                          self_refresh_d;
  logic                          busy_q;
  logic                          busy_d;
  logic                          wm_timeout_q;
  logic                          wm_timeout_d;
  logic                          refused_q;  // last switch refused at its table copy
  logic                          refused_d;
  logic       [NUM_CHANNELS-1:0] inj_done_q;
  logic       [NUM_CHANNELS-1:0] inj_done_d;
  logic       [   MRW_IDX_W-1:0] mrw_index_q;
  logic       [   MRW_IDX_W-1:0] mrw_index_d;
  logic       [     COUNT_W-1:0] count_q;
  logic       [     COUNT_W-1:0] count_d;
  phy_req_e                      phy_type_q;
  phy_req_e                      phy_type_d;
  logic                          sr_mode_q;  // sequence is a self-refresh entry
  logic                          sr_mode_d;
  logic                          stop_q;  // clock stop request
  logic                          stop_d;
  logic                          sr_exit_q;
  logic                          sr_exit_d;
  logic                          sr_wake_q;  // exit reason held in self-refresh
  logic                          sr_wake_d;

  // INJECTION
  logic                          inject_state;
  logic       [NUM_CHANNELS-1:0] inj_valid;
  logic                          inj_all;
  phy_cmd_t                      inj_cmd;
  logic                          search_found;
  logic       [   MRW_IDX_W-1:0] search_index;

  fy_fsw_inject u_inject (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .state_i    (state_q),
      .phase_i    (phase_q),
      .init_i     (init_q),
      .mrw_i      (mrw_q),
      .mrw_index_i(mrw_index_q),
      .inj_done_i (inj_done_q),
      .inj_ready_i(inj_ready_i),
      .inject_o   (inject_state),
      .inj_valid_o(inj_valid),
      .inj_all_o  (inj_all),
      .inj_cmd_o  (inj_cmd),
      .found_o    (search_found),
      .index_o    (search_index)
  );

  // SEQUENCER
  logic resume;
  logic mrw_next;
  logic mrw_done;
  logic quiet;
  logic sr_leave;
  logic stop_held;
  logic switch_done_event;
  logic init_done_event;
  logic refused_event;

  assign quiet = (count_q >= COUNT_W'(QUIET_SETTLE)) && !(|inflight_i) && (hold_q || (&q_empty_i));
  assign sr_leave = sr_exit_q || !ports_idle_i || step_pending_i || sw_pending_i;
  assign stop_held = port_reset_busy_i || status_busy_i;

  always_comb begin
    state_d           = state_q;
    init_d            = init_q;
    phase_d           = phase_q;
    target_d          = target_q;
    next_timing_d     = next_timing_q;
    mrw_d             = mrw_q;
    timing_d          = timing_q;
    cur_sp_d          = cur_sp_q;
    ready_d           = ready_q;
    admit_stop_d      = admit_stop_q;
    hold_d            = hold_q;
    table_req_d       = table_req_q;
    ref_settle_d      = ref_settle_q;
    ref_hold_d        = ref_hold_q;
    budget_start_d    = 1'b0;
    self_refresh_d    = self_refresh_q;
    busy_d            = busy_q;
    wm_timeout_d      = wm_timeout_q;
    refused_d         = refused_q;
    mrw_index_d       = mrw_index_q;
    count_d           = count_q + 1'b1;
    phy_type_d        = phy_type_q;
    sr_mode_d         = sr_mode_q;
    stop_d            = stop_q;
    sr_exit_d         = sr_exit_q;
    inj_done_d        = inj_done_q | (inj_ready_i & inj_valid);
    switch_done_event = 1'b0;
    init_done_event   = 1'b0;
    refused_event     = 1'b0;
    phy_raise         = 1'b0;
    phy_lower         = 1'b0;
    clk_raise         = 1'b0;
    clk_lower         = 1'b0;
    resume            = 1'b0;
    mrw_next          = 1'b0;
    mrw_done          = 1'b0;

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
        if (cancel_i) begin
          table_req_d = 1'b0;
          busy_d      = 1'b0;
          state_d     = init_q ? S_INIT_WAIT : S_IDLE;
        end else if (table_valid_i) begin
          next_timing_d  = table_timing_i;
          mrw_d          = table_mrw_i;
          budget_start_d = !init_q;
          if (init_q) begin
            phy_type_d = PHY_REQ_INIT;
            state_d    = S_PHY_RAISE;
          end else begin
            state_d = S_BUDGET;
          end
        end
      end

      // A switch whose waits the settle level cannot cover is dropped here,
      // before admission stops.
      S_BUDGET: begin
        if (budget_done_i && budget_refused_i) begin
          table_req_d   = 1'b0;
          busy_d        = 1'b0;
          refused_d     = 1'b1;
          refused_event = 1'b1;
          state_d       = S_IDLE;
        end else if (budget_done_i && rt_present_i) begin
          refused_d    = 1'b0;
          wm_timeout_d = 1'b0;
          state_d      = S_RT_WAIT;
        end else if (budget_done_i) begin
          refused_d    = 1'b0;
          admit_stop_d = 1'b1;
          hold_d       = !cfg_i.drain_mode;
          state_d      = S_QUIET;
        end
      end

      S_RT_WAIT: begin
        if ((rt_level_i >= cfg_i.rt_watermark) || rt_idle_i
            || (count_q >= COUNT_W'(cfg_i.rt_timeout))) begin
          wm_timeout_d = !((rt_level_i >= cfg_i.rt_watermark) || rt_idle_i);
          admit_stop_d = 1'b1;
          hold_d       = !cfg_i.drain_mode;
          state_d      = S_QUIET;
        end
      end

      S_QUIET: begin
        if (quiet && budget_done_i) begin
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
      // their copies need cclk edges. An exit reason that is present before
      // the request rises ends self-refresh with no stop. One that arrives
      // later raises sr_wake_o, which keeps cclk running until the handshake
      // is over, and the SRX then follows from S_SR_IDLE.
      S_SR_STOP: begin
        if (!clk_req_o && sr_leave) begin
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
      // may then stop again. An exit reason ends the wait at once.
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
          init_d          = 1'b0;
          ready_d         = 1'b1;
          admit_stop_d    = 1'b0;
          table_req_d     = 1'b0;
          init_done_event = 1'b1;
          state_d         = S_IDLE;
        end
      end

      S_IDLE: begin
        if (sr_go_i || (sw_go_i && (sw_cmd_i.op == SW_SR_ENTER))) begin
          sr_mode_d      = 1'b1;
          budget_start_d = 1'b1;
          target_d       = cur_sp_q;
          admit_stop_d   = 1'b1;
          hold_d         = 1'b0;
          state_d        = S_QUIET;
        end else if (step_go_i || sw_go_i) begin
          target_d = step_go_i ? step_target_i : sw_cmd_i.sp;
          if (!step_go_i && (sw_cmd_i.sp == cur_sp_q)) begin
            switch_done_event = 1'b1;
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
      admit_stop_d      = 1'b0;
      hold_d            = 1'b0;
      table_req_d       = 1'b0;
      busy_d            = 1'b0;
      switch_done_event = 1'b1;
      state_d           = S_IDLE;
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

    if (sr_exit_i) begin
      sr_exit_d = 1'b1;
    end
  end

  // WAKE
  // The clock generator may stop cclk once it has acknowledged a stop
  // request, so an exit reason held in cclk must keep wake_o high by itself.
  // The flag is set from the next values of the reasons and rises at the
  // same edge as the reason. For a command this is the edge after its word
  // arrives from the command crossing, whose acknowledge rose with that word.
  // cmd_pending_q in pclk falls only after that acknowledge has fallen again,
  // and the acknowledge falls two cclk edges after this one at the earliest,
  // once the dropped request has passed its two synchronizer stages. The pclk
  // flag therefore falls only after this flag has risen.
  assign sr_wake_d = (state_d inside {S_SR_STOP, S_SR_WAKE, S_SR_IDLE})
      && (sr_exit_d || pending_next_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sr_wake_q <= 1'b0;
    end else begin
      sr_wake_q <= sr_wake_d;
    end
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
      refused_q      <= 1'b0;
      inj_done_q     <= '0;
      mrw_index_q    <= '0;
      count_q        <= '0;
      phy_type_q     <= PHY_REQ_INIT;
      sr_mode_q      <= 1'b0;
      stop_q         <= 1'b0;
      sr_exit_q      <= 1'b0;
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
      refused_q      <= refused_d;
      inj_done_q     <= inj_done_d;
      mrw_index_q    <= mrw_index_d;
      count_q        <= count_d;
      phy_type_q     <= phy_type_d;
      sr_mode_q      <= sr_mode_d;
      stop_q         <= stop_d;
      sr_exit_q      <= sr_exit_d;
    end
  end

  // OUTPUTS
  assign table_req_o         = table_req_q;
  assign target_o            = target_q;
  assign budget_start_o      = budget_start_q;
  assign sr_mode_o           = sr_mode_q;
  assign next_timing_o       = next_timing_q;
  assign mrw_o               = mrw_q;
  assign timing_o            = timing_q;
  assign cur_sp_o            = cur_sp_q;
  assign cur_sp_next_o       = cur_sp_d;
  assign ready_o             = ready_q;
  assign admit_stop_o        = admit_stop_q;
  assign hold_o              = hold_q;
  assign idle_o              = (state_q == S_IDLE);
  assign sr_exit_busy_o      = (state_q == S_SRX);
  assign inject_o            = inject_state;
  assign inj_valid_o         = inj_valid;
  assign inj_cmd_o           = inj_cmd;
  assign ref_settle_o        = ref_settle_q;
  assign ref_hold_o          = ref_hold_q;
  assign self_refresh_o      = self_refresh_q;
  assign sre_taken_o         = (state_q == S_SRE) && inj_all;
  assign resume_o            = resume;
  assign clk_stop_o          = stop_q;
  assign sr_wake_o           = sr_wake_q;
  assign phy_req_type_o      = phy_type_q;
  assign busy_o              = busy_q;
  assign wm_timeout_o        = wm_timeout_q;
  assign switch_refused_o    = refused_q;
  assign switch_done_event_o = switch_done_event;
  assign init_done_event_o   = init_done_event;
  assign refused_event_o     = refused_event;

  // ASSERTIONS
  logic sr_held;  // exit reason held in self-refresh

  assign sr_held = (state_q inside {S_SR_STOP, S_SR_WAKE, S_SR_IDLE})
      && (sr_exit_q || step_pending_i || sw_pending_i);

  `FY_ASSERT(a_settle_after_budget, (state_q == S_SETTLE) |-> budget_done_i, clk_i, rst_ni)
  `FY_ASSERT(a_hold_not_settle, !(ref_hold_o && ref_settle_o), clk_i, rst_ni)
  `FY_ASSERT(a_table_sp_stable, table_req_o && $past(table_req_o) |-> $stable(target_o), clk_i,
             rst_ni)
  `FY_ASSERT(a_clk_data_stable, clk_req_o || !clk_released |-> $stable(target_o), clk_i, rst_ni)
  `FY_ASSERT(a_phy_data_stable, (|phy_req_o) || !phy_released |-> $stable(target_o) && $stable
                                (phy_req_type_o), clk_i, rst_ni)
  `FY_ASSERT(a_timing_in_self_refresh,
             $changed(timing_o) |-> $past(self_refresh_q) || $past(init_q), clk_i, rst_ni)
  `FY_ASSERT(a_hold_in_switch, hold_o |-> admit_stop_o && busy_q, clk_i, rst_ni)
  `FY_ASSERT(a_stop_in_self_refresh, clk_stop_o |-> self_refresh_q, clk_i, rst_ni)
  `FY_ASSERT(a_no_stop_port_reset, clk_raise && (state_q == S_SR_STOP) |-> !port_reset_busy_i,
             clk_i, rst_ni)
  `FY_ASSERT(a_no_stop_status_busy, clk_raise && (state_q == S_SR_STOP) |-> !status_busy_i, clk_i,
             rst_ni)
  `FY_ASSERT(a_stop_held_no_request,
             (state_q == S_SR_STOP) && !clk_req_o && status_busy_i |=> !clk_req_o, clk_i, rst_ni)
  `FY_ASSERT(a_sr_wake_reason, sr_held |-> sr_wake_o, clk_i, rst_ni)
  `FY_ASSERT(a_sr_wake_only_reason, sr_wake_o |-> sr_held, clk_i, rst_ni)
  `FY_ASSERT(a_sr_wake_no_stop, sr_wake_o |-> !clk_raise, clk_i, rst_ni)
  `FY_ASSERT(a_port_reset_in_sr,
             (state_q == S_SR_IDLE) && port_reset_busy_i && !sr_leave |=> state_q == S_SR_IDLE,
             clk_i, rst_ni)
  `FY_ASSERT(
      a_refused_before_stop,
      (state_q == S_BUDGET) && budget_done_i && budget_refused_i |=> !admit_stop_o && (state_q == S_IDLE) && $stable
      (cur_sp_o) && !table_req_o && !busy_o, clk_i, rst_ni)
  `FY_ASSERT(a_refused_not_self_refresh, (state_q == S_BUDGET) |-> !sr_mode_q && !init_q, clk_i,
             rst_ni)
  // The register rules keep every table within the bound, so a self-refresh
  // entry is never refused and must never settle past it either.
  `FY_ASSERT(a_self_refresh_within_bound, (state_q == S_SETTLE) && sr_mode_q |-> !budget_refused_i,
             clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)

endmodule
