// Unit testbench for the sequencer with models of the clock generator, PHY and channels.
`timescale 1ps / 1ps

module tb_fy_fsw;
  import fy_pkg::*;

  // PARAMETERS
  localparam int unsigned Switches = 40;
  localparam int unsigned OverheadLimit = 96;  // cycles, from the requirements
  localparam int unsigned StepTimeout = 20000;  // cclk cycles for any awaited event
  localparam int unsigned HalfPeriod[3] = '{1562, 3125, 6250};

  // CLOCK GENERATOR MODEL
  logic              cclk = 1'b0;
  int unsigned       cclk_half = HalfPeriod[2];
  int unsigned       clk_sp_now = 2;  // rate cclk runs at
  int unsigned       clk_changes = 0;
  logic              clk_req;
  logic        [1:0] clk_sp;
  logic              clk_stop;
  logic              clk_ack = 1'b0;

  bit                cclk_run = 1'b1;
  logic              wake;  // stands for wake_o of the core
  logic              sr_wake;
  bit                bench_wake = 1'b0;
  int unsigned       clk_stops = 0;

  always begin
    #(cclk_half);
    if (cclk_run || cclk) cclk = ~cclk;
  end

  initial begin
    forever begin
      wait (clk_req === 1'b1);
      #($urandom_range(300_000, 50_000));  // lock time
      @(negedge cclk);
      if (!clk_stop) begin
        cclk_half  = HalfPeriod[clk_sp];
        clk_sp_now = clk_sp;
        clk_changes++;
        clk_ack = 1'b1;
      end else begin
        check(clk_sp == clk_sp_now, "clock stop request names another set point");
        clk_ack = 1'b1;
        #($urandom_range(20_000, 1_000));
        clk_stops++;
        cclk_run = 1'b0;
        #($urandom_range(50_000, 1_000));
        wait (wake === 1'b1);
        cclk_run = 1'b1;
      end
      wait (clk_req === 1'b0);
      #($urandom_range(20_000, 1_000));
      @(negedge cclk);
      clk_ack = 1'b0;
    end
  end

  assign wake = bench_wake || !ports_idle || port_reset_busy || sr_wake;

  // STATUS COPY MODEL
  // Stands in for the register block. SELF_REFRESH reaches pclk a random
  // number of cycles after it changes, and status_hold keeps the copy busy.
  bit   status_model = 1'b0;
  bit   status_hold = 1'b0;
  logic sr_shown = 1'b0;

  assign status_busy = status_model && (status_hold || (sr_state !== sr_shown));

  initial begin
    forever begin
      @(posedge cclk);
      if (sr_state !== sr_shown) begin
        repeat ($urandom_range(40, 2)) @(posedge cclk);
        sr_shown = sr_state;
      end
    end
  end

  // RESET
  logic cresetn = 1'b1;
  logic rst_n;

  fy_reset_sync u_rst_sync (
      .clk_i (cclk),
      .rst_ni(cresetn),
      .rst_no(rst_n)
  );

  // DUT
  ctrl_cfg_t                      cfg = '0;
  logic                           sw_cmd_valid = 1'b0;
  sw_cmd_t                        sw_cmd = '0;
  logic                           table_req;
  logic        [        SP_W-1:0] table_sp;
  logic                           table_valid = 1'b0;
  timing_t                        table_timing = '0;
  mrw_table_t                     table_mrw = '0;
  timing_t                        timing;
  logic        [        SP_W-1:0] cur_sp;
  logic                           ctrl_ready;
  logic                           admit_stop;
  logic                           hold;
  logic        [NUM_CHANNELS-1:0] inj_valid;
  phy_cmd_t    [NUM_CHANNELS-1:0] inj_cmd;
  logic        [NUM_CHANNELS-1:0] inj_ready = '0;
  logic        [NUM_CHANNELS-1:0] q_empty = '1;
  logic        [NUM_CHANNELS-1:0] inflight = '0;
  logic                           ref_settle;
  logic        [             4:0] ref_level;
  logic                           ref_hold;
  logic        [NUM_CHANNELS-1:0] banks_idle = '1;
  logic        [NUM_CHANNELS-1:0] ref_settled = '0;
  logic                           self_refresh;
  logic        [NUM_CHANNELS-1:0] step_down = '0;
  logic        [NUM_CHANNELS-1:0] ref_due;
  logic                           rt_present = 1'b0;
  logic                           ports_idle = 1'b0;
  logic                           port_reset_busy = 1'b0;
  logic                           status_busy;
  logic                           rt_idle = 1'b0;
  logic        [             7:0] rt_level = '0;
  logic        [NUM_CHANNELS-1:0] phy_req;
  phy_req_e                       phy_req_type;
  logic        [        SP_W-1:0] phy_req_sp;
  logic        [NUM_CHANNELS-1:0] phy_ack = '0;
  logic                           switch_busy;
  logic                           sr_state;
  logic        [NUM_CHANNELS-1:0] power_down;
  logic                           wm_timeout;
  logic                           switch_refused;
  ctrl_event_t                    ctrl_event;

  fy_fsw u_dut (
      .clk_i               (cclk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .sw_cmd_valid_i      (sw_cmd_valid),
      .sw_cmd_i            (sw_cmd),
      .table_req_o         (table_req),
      .table_sp_o          (table_sp),
      .table_valid_i       (table_valid),
      .table_timing_i      (table_timing),
      .table_mrw_i         (table_mrw),
      .timing_o            (timing),
      .cur_sp_o            (cur_sp),
      .ctrl_ready_o        (ctrl_ready),
      .admit_stop_o        (admit_stop),
      .hold_o              (hold),
      .inj_valid_o         (inj_valid),
      .inj_cmd_o           (inj_cmd),
      .inj_ready_i         (inj_ready),
      .q_empty_i           (q_empty),
      .inflight_i          (inflight),
      .banks_idle_i        (banks_idle),
      .ports_idle_i        (ports_idle),
      .port_reset_busy_i   (port_reset_busy),
      .status_busy_i       (status_busy),
      .ref_settle_o        (ref_settle),
      .ref_level_o         (ref_level),
      .ref_hold_o          (ref_hold),
      .ref_settled_i       (ref_settled),
      .ref_due_i           (ref_due),
      .self_refresh_o      (self_refresh),
      .step_down_i         (step_down),
      .rt_present_i        (rt_present),
      .rt_idle_i           (rt_idle),
      .rt_level_i          (rt_level),
      .clk_req_o           (clk_req),
      .clk_sp_o            (clk_sp),
      .clk_stop_o          (clk_stop),
      .clk_ack_i           (clk_ack),
      .sr_wake_o           (sr_wake),
      .phy_req_o           (phy_req),
      .phy_req_type_o      (phy_req_type),
      .phy_req_sp_o        (phy_req_sp),
      .phy_ack_i           (phy_ack),
      .switch_busy_o       (switch_busy),
      .self_refresh_state_o(sr_state),
      .power_down_o        (power_down),
      .wm_timeout_o        (wm_timeout),
      .switch_refused_o    (switch_refused),
      .event_o             (ctrl_event)
  );

  // CHECK COUNTS
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // TABLES
  timing_t    sp_timing[3];
  mrw_table_t sp_mrw   [3];

  // The waits of the settle rule are drawn above the longest wait of the
  // scheduler model (31 cycles), so the rule covers the model, and tREFIpb
  // is then raised until every switch between two set points is within the
  // bound.
  localparam int unsigned RuleWaitMin = 34;
  localparam int unsigned RuleWaitMax = 60;

  function automatic logic [7:0] rule_wait();
    return 8'($urandom_range(RuleWaitMax, RuleWaitMin));
  endfunction

  function automatic void tables_randomize();
    bit fits;
    for (int unsigned s = 0; s < 3; s++) begin
      sp_timing[s] = timing_t'({
        $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
      });
      sp_timing[s].t_rp      = rule_wait();
      sp_timing[s].t_ras     = rule_wait();
      sp_timing[s].t_rtp     = rule_wait();
      sp_timing[s].t_wr      = rule_wait();
      sp_timing[s].t_rfcpb   = rule_wait();
      sp_timing[s].t_rfcab   = rule_wait();
      sp_timing[s].t_pbr2pbr = rule_wait();
      sp_timing[s].t_mrw     = rule_wait();
      sp_timing[s].t_mrd     = rule_wait();
      sp_timing[s].t_xp      = rule_wait();
      sp_timing[s].t_xsr     = rule_wait();
      sp_timing[s].t_refipb  = 12'($urandom_range(200, 50));
      for (int unsigned n = 0; n < MRW_ENTRIES; n++) begin
        sp_mrw[s][n].valid = ($urandom_range(3) != 0);
        sp_mrw[s][n].after = $urandom_range(1);
        sp_mrw[s][n].addr  = 8'($urandom());
        sp_mrw[s][n].data  = 8'($urandom());
        sp_mrw[s][n].delay = ($urandom_range(3) == 0) ? 8'($urandom_range(6)) : 8'd0;
      end
    end
    do begin
      fits = 1'b1;
      for (int unsigned a = 0; a < 3; a++) begin
        for (int unsigned b = 0; b < 3; b++) begin
          if (a != b && rule_intervals_sum(sp_timing[a], sp_timing[b], sp_mrw[b], 1'b0) > 14) begin
            fits = 1'b0;
          end
        end
      end
      if (!fits) begin
        for (int unsigned s = 0; s < 3; s++) begin
          sp_timing[s].t_refipb = 12'(sp_timing[s].t_refipb + sp_timing[s].t_refipb / 8 + 1);
        end
      end
    end while (!fits);
  endfunction

  // Table copy answers after a random time, and only for the raised request.
  int unsigned table_delay_extra = 0;

  initial begin
    forever begin
      @(posedge cclk);
      if (rst_n && table_req && !table_valid) begin
        repeat ($urandom_range(12, 4) + table_delay_extra) @(posedge cclk);
        if (table_req) begin
          #1;
          table_timing = sp_timing[table_sp];
          table_mrw    = sp_mrw[table_sp];
          table_valid  = 1'b1;
          @(posedge cclk);
          #1;
          table_valid = 1'b0;
          wait (!table_req || !rst_n);
        end
      end
    end
  end

  // PHY MODEL
  int unsigned phy_delay_max = 8;
  int unsigned phy_delay_min = 1;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_phy
    initial begin
      forever begin
        wait (phy_req[c] === 1'b1);
        repeat ($urandom_range(phy_delay_max, 1)) @(posedge cclk);
        #1;
        phy_ack[c] = 1'b1;
        wait (phy_req[c] === 1'b0);
        repeat ($urandom_range(phy_delay_max, phy_delay_min)) @(posedge cclk);
        #1;
        phy_ack[c] = 1'b0;
      end
    end
  end

  // SCHEDULER MODEL
  // Issues an injected command after a random wait that stands for the
  // programmed DRAM waits, and logs it.
  typedef struct {
    phy_cmd_e cmd;
    logic [7:0] addr;
    logic [7:0] data;
    longint cycle;
    int unsigned waited;  // cycles of modelled DRAM wait before the issue
  } issued_t;

  issued_t                        issued              [NUM_CHANNELS] [$];
  int unsigned                    inj_wait            [NUM_CHANNELS];
  int unsigned                    inj_waited          [NUM_CHANNELS];
  longint                         cycle = 0;
  phy_cmd_t                       inj_held            [NUM_CHANNELS];
  logic        [NUM_CHANNELS-1:0] inj_valid_past = '0;
  logic        [NUM_CHANNELS-1:0] inj_ready_past = '0;

  always @(posedge cclk) begin
    cycle <= cycle + 1;
    inj_valid_past <= inj_valid;
    inj_ready_past <= inj_ready;
  end

  // Power-down timing of the model, in cycles: PDE to PDX and PDX to any
  // command.
  int unsigned t_cke = 4;
  int unsigned t_xp = 6;

  // REFRESH MODEL
  // One refresh comes due per tREFIpb while enabled. The model issues a due
  // REFpb in a cycle with no injected command, outside power-down and after
  // tXP. A test can add a due refresh at once with force_ref_req.
  bit          ref_model_on = 1'b0;
  int unsigned ref_credit          [NUM_CHANNELS] = '{default: 0};
  int unsigned force_ref_req       [NUM_CHANNELS] = '{default: 0};
  int unsigned force_ref_done      [NUM_CHANNELS] = '{default: 0};
  bit          in_pd               [NUM_CHANNELS] = '{default: 0};
  int unsigned hold_off            [NUM_CHANNELS] = '{default: 0};  // tCKE or tXP left
  bit          in_xp               [NUM_CHANNELS] = '{default: 0};
  longint      due_since           [NUM_CHANNELS] = '{default: 0};
  int unsigned ref_issued          [NUM_CHANNELS] = '{default: 0};
  int unsigned refi_count = 0;

  always @(posedge cclk) begin
    if (ref_model_on && (refi_count + 1 >= timing.t_refipb)) refi_count <= 0;
    else if (ref_model_on) refi_count <= refi_count + 1;
    else refi_count <= 0;
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_ref_due
    assign ref_due[c] = ref_model_on && ((ref_credit[c] > 0) || (force_ref_req[c] != force_ref_done[c]));
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_sched
    logic pde_valid_past = 1'b0;
    logic ref_due_past = 1'b0;
    logic idle_past = 1'b0;
    longint idle_since = 0;  // first cycle of the current idle stretch

    always @(posedge cclk or negedge rst_n) begin
      if (!rst_n) begin
        inj_ready[c]  <= 1'b0;
        inj_wait[c]   <= $urandom_range(3);
        inj_waited[c] <= 0;
        in_pd[c]      <= 1'b0;
        hold_off[c]   <= 0;
        in_xp[c]      <= 1'b0;
      end else begin
        inj_ready[c] <= 1'b0;
        if (hold_off[c] > 0) hold_off[c] <= hold_off[c] - 1;
        if (hold_off[c] <= 1) in_xp[c] <= 1'b0;

        // Refresh credit, due time and issue
        begin
          int unsigned credit;
          credit = ref_credit[c];
          if (ref_model_on && (refi_count + 1 >= timing.t_refipb)) credit++;
          if (force_ref_req[c] != force_ref_done[c]) begin
            credit++;
            force_ref_done[c] <= force_ref_req[c];
          end
          if (ref_model_on && (ref_credit[c] > 0) && !inj_valid[c] && !in_pd[c]
              && (hold_off[c] == 0)) begin
            credit--;
            ref_issued[c]++;
            issued[c].push_back('{CMD_REFPB, 8'h00, 8'h00, cycle, 0});
          end
          if (!ref_model_on) credit = 0;
          if ((ref_credit[c] == 0) && (credit > 0)) due_since[c] <= cycle;
          else if (credit < ref_credit[c]) due_since[c] <= cycle;
          if ((credit > 0) && (ref_credit[c] > 0)
              && (cycle - due_since[c] == longint'(timing.t_refipb))) begin
            check(1'b0, $sformatf(
                  "ch%0d: refresh due for %0d cycles and not issued", c, timing.t_refipb));
          end
          ref_credit[c] <= credit;
        end

        // Power-down entry only with the channel idle and no refresh due
        if (inj_valid[c] && (inj_cmd[c].cmd == CMD_PDE) && !pde_valid_past) begin
          check(!ref_due_past && idle_past, $sformatf(
                "ch%0d: PDE raised with a refresh due or the channel busy", c));
          check(cycle - idle_since >= longint'(cfg.pd_idle), $sformatf(
                "ch%0d: PDE %0d cycles into the idle time, PD_IDLE %0d", c, cycle - idle_since,
                cfg.pd_idle));
          check(banks_idle[c], $sformatf("ch%0d: PDE with a bank open", c));
        end
        if ((q_empty[c] && !inflight[c] && ports_idle) && !idle_past) idle_since <= cycle;
        pde_valid_past <= inj_valid[c] && (inj_cmd[c].cmd == CMD_PDE);
        ref_due_past   <= ref_due[c];
        idle_past      <= q_empty[c] && !inflight[c] && ports_idle;

        if (inj_valid[c] && inj_ready[c]) begin
          if (inj_cmd[c].cmd inside {CMD_PREAB, CMD_SRE}) begin
            check(!inflight[c] && (hold || q_empty[c]), $sformatf(
                  "ch%0d: %s with the channel not quiet", c, inj_cmd[c].cmd.name()));
          end
          // Banks close once the PREAB is taken
          if (inj_cmd[c].cmd == CMD_PREAB) banks_idle[c] <= 1'b1;
          if (inj_cmd[c].cmd == CMD_PDE) begin
            in_pd[c]    <= 1'b1;
            hold_off[c] <= t_cke;
          end
          if (inj_cmd[c].cmd == CMD_PDX) begin
            in_pd[c]    <= 1'b0;
            hold_off[c] <= t_xp;
            in_xp[c]    <= 1'b1;
          end
          issued[c].push_back('{inj_cmd[c].cmd, inj_cmd[c].mr_addr, inj_cmd[c].mr_data, cycle,
                              inj_waited[c]});
          inj_waited[c] <= 0;
          inj_wait[c]   <= ($urandom_range(7) == 0) ? $urandom_range(30, 8) : $urandom_range(3);
        end else if (inj_valid[c]) begin
          if (inj_wait[c] == 0 && hold_off[c] <= 1) begin
            inj_ready[c] <= 1'b1;
          end else begin
            if (inj_wait[c] > 0) inj_wait[c] <= inj_wait[c] - 1;
            inj_waited[c] <= inj_waited[c] + 1;
          end
        end
        // A command is held until it is taken.
        if (inj_valid[c] && inj_valid_past[c] && !inj_ready_past[c]) begin
          check(inj_cmd[c] == inj_held[c], "injected command changed before it was taken");
        end
        inj_held[c] <= inj_cmd[c];
        if (inj_valid_past[c] && !inj_ready_past[c]) begin
          check(inj_valid[c], "injected command withdrawn before it was taken");
        end
      end
    end
  end

  // QUEUE, READ AND REFRESH MODELS
  bit     traffic = 1'b0;
  longint settle_wait = 0;

  initial begin
    forever begin
      @(posedge cclk);
      if (traffic && ctrl_ready && !admit_stop) begin
        #1;
        q_empty  = '0;
        inflight = '1;
      end
      if (admit_stop && !q_empty[0] && ctrl_ready) begin
        // Drain mode serves the queue first, with reads in flight coming and
        // going, and hold mode only finishes reads.
        if (!hold) begin
          repeat ($urandom_range(
              40, 5
          )) begin
            @(posedge cclk);
            #1;
            inflight = NUM_CHANNELS'($urandom_range(3));
          end
          #1;
          inflight = '1;
        end
        repeat ($urandom_range(20, 3)) @(posedge cclk);
        #1;
        inflight = '0;
        if (!hold) q_empty = '1;
        wait (!admit_stop || !rst_n);
      end
    end
  end

  initial begin
    forever begin
      @(posedge cclk);
      if (ref_settle && !ref_settled[0]) begin
        int unsigned w;
        w = $urandom_range(3) == 0 ? $urandom_range(60, 1) : 0;
        repeat (w) @(posedge cclk);
        settle_wait += w;
        #1;
        ref_settled = '1;
      end else if (!ref_settle) begin
        #1;
        ref_settled = '0;
      end
    end
  end

  // SETTLE LEVEL
  // Level of the switch rule from the tables of both set points and
  // REFCFG.SETTLE: Na and Nb intervals of tREFIpb cover the waits before and
  // after the clock change, with 3 cycles per phase and a wait of 0 taken
  // as 1.
  function automatic int rule_intervals(input int unsigned length, input int unsigned refi);
    if (refi == 0) refi = 1;
    return int'((length + refi - 1) / refi);
  endfunction

  function automatic int unsigned rule_wait_of(input logic [7:0] value);
    return (value == 0) ? 1 : int'(value);
  endfunction

  function automatic int rule_intervals_sum(input timing_t now, input timing_t next,
                                            input mrw_table_t mrw, input bit sr_entry);
    int unsigned span_before;
    int unsigned span_after;
    span_before = 1;
    if (now.t_rfcab > span_before) span_before = now.t_rfcab;
    if (now.t_rfcpb > span_before) span_before = now.t_rfcpb;
    if (now.t_pbr2pbr > span_before) span_before = now.t_pbr2pbr;
    if (now.t_ras > span_before) span_before = now.t_ras;
    if (now.t_rtp > span_before) span_before = now.t_rtp;
    if (now.t_wr > span_before) span_before = now.t_wr;
    if (now.t_xp > span_before) span_before = now.t_xp;
    span_before += rule_wait_of(now.t_rp) + 3;
    span_after = rule_wait_of(next.t_xsr) + 3;
    for (int n = 0; n < MRW_ENTRIES; n++) begin
      if (!sr_entry && mrw[n].valid && mrw[n].after) begin
        span_after += rule_wait_of(next.t_mrw) + rule_wait_of(next.t_mrd) + int'(mrw[n].delay);
      end else if (!sr_entry && mrw[n].valid) begin
        span_before += rule_wait_of(now.t_mrw) + rule_wait_of(now.t_mrd) + int'(mrw[n].delay);
      end
    end
    return rule_intervals(span_before, now.t_refipb) + rule_intervals(span_after, next.t_refipb);
  endfunction

  function automatic int rule_level(input timing_t now, input timing_t next, input mrw_table_t mrw,
                                    input bit sr_entry, input logic [4:0] settle);
    int level;
    level = 6 - rule_intervals_sum(now, next, mrw, sr_entry);
    if (int'($signed(settle)) < level) level = int'($signed(settle));
    if (level < -8) level = -8;
    if (level > 6) level = 6;
    return level;
  endfunction

  logic        settle_past = 1'b0;
  int unsigned level_checks = 0;
  int unsigned hold_mrws = 0;

  always @(posedge cclk) begin
    if (rst_n && ref_settle && !settle_past) begin
      int expected;
      expected = rule_level(timing, switch_busy ? sp_timing[table_sp] : timing,
                            sp_mrw[table_sp], !switch_busy, cfg.ref_settle);
      check(int'($signed(ref_level)) == expected, $sformatf(
            "settle level %0d, rule gives %0d (SETTLE %0d)", $signed(ref_level), expected,
            $signed(cfg.ref_settle)));
      level_checks++;
    end
    // No refresh between the MRW entries of a switch
    if (rst_n && switch_busy && inj_valid[0] && inj_ready[0] && inj_cmd[0].cmd == CMD_MRW) begin
      check(ref_hold && !ref_settle, "MRW of a switch outside the refresh hold");
      hold_mrws++;
    end
    settle_past <= rst_n && ref_settle;
  end

  // HANDSHAKE MONITORS
  // Values sampled at a rising edge belong to the cycle that ends there, so
  // every stamp below uses one counter and one sampling point.
  longint hs_latency = 0;  // cycles from request edge to acknowledge edge, summed
  longint phy_edge_cycle = 0;
  longint clk_edge_cycle = 0;
  longint stop_cycle = 0;
  longint resume_cycle = 0;
  longint empty_cycle = 0;
  int unsigned timing_changes = 0;
  bit clk_acked_seen = 1'b0;  // acknowledge rose in the current clock handshake
  logic clk_req_past = 1'b0;
  logic clk_ack_past = 1'b0;
  logic phy_req_past = 1'b0;
  logic [NUM_CHANNELS-1:0] phy_ack_past = '0;
  logic stop_past = 1'b0;
  logic empty_past = 1'b0;
  timing_t timing_past = '0;

  always @(posedge cclk) begin
    if (rst_n) begin
      if (clk_req && !clk_req_past) begin
        check(!clk_ack, "clock request rose with its acknowledge high");
        check(clk_stop || (&phy_req && &phy_ack),
              "clock request outside an acknowledged PHY request");
        check(!clk_stop || sr_state, "clock stop request outside self-refresh");
        check(!clk_stop || !port_reset_busy, "clock stop request during a port reset");
        check(!clk_stop || !status_busy, "clock stop request before the status reached pclk");
        clk_edge_cycle = cycle;
        clk_acked_seen = 1'b0;
      end
      if (!clk_req && clk_req_past) clk_edge_cycle = cycle;
      if (clk_ack && !clk_ack_past) begin
        hs_latency += cycle - clk_edge_cycle;
        clk_acked_seen = 1'b1;
      end
      if (!clk_ack && clk_ack_past) hs_latency += cycle - clk_edge_cycle;
      if (phy_req[0] && !phy_req_past) begin
        check(phy_ack == '0, "PHY request rose with an acknowledge high");
        phy_edge_cycle = cycle;
      end
      if (!phy_req[0] && phy_req_past) begin
        check(!clk_req && !clk_ack, "PHY request fell before the clock handshake ended");
        phy_edge_cycle = cycle;
      end
      if (phy_req[0] && (&phy_ack) && !(&phy_ack_past)) hs_latency += cycle - phy_edge_cycle;
      if (!phy_req[0] && (phy_ack == '0) && (phy_ack_past != '0)) begin
        hs_latency += cycle - phy_edge_cycle;
      end
      check(phy_req[0] == phy_req[1], "PHY requests of the two channels differ");
      if (timing != timing_past) begin
        timing_changes++;
        check(clk_acked_seen && clk_sp_now == clk_sp,
              "timing table changed before the clock acknowledge");
        check(self_refresh || !ctrl_ready, "timing table changed outside self-refresh");
      end
      if (admit_stop && !stop_past) stop_cycle = cycle;
      if (!admit_stop && stop_past) resume_cycle = cycle;
      if ((&q_empty) && !(|inflight) && !empty_past) empty_cycle = cycle;
    end
    clk_req_past = clk_req;
    clk_ack_past = clk_ack;
    phy_req_past = phy_req[0];
    phy_ack_past = phy_ack;
    stop_past    = admit_stop;
    empty_past   = (&q_empty) && !(|inflight);
    timing_past  = timing;
  end

  // TRACE
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");
  always @(posedge cclk) begin
    if (trace && u_dut.u_seq.state_q != u_dut.u_seq.state_d) begin
      $display("%0t trace: %s -> %s", $time, u_dut.u_seq.state_q.name(), u_dut.u_seq.state_d.name());
    end
    if (trace && (u_dut.u_req.sr_count_q % 64 == 1)) begin
      $display("%0t trace: sr_count %0d idle_all %b want %b pd %b req %b ack %b stop %b", $time,
               u_dut.u_req.sr_count_q, u_dut.u_req.idle_all, u_dut.want_action, power_down, clk_req, clk_ack,
               clk_stop);
    end
  end

  // REQUEST LOGS
  // Targets of the rate changes at the clock generator, and every PHY request.
  typedef struct {
    phy_req_e    kind;
    int unsigned sp;
  } phy_log_t;

  int unsigned clk_change_log      [$];
  phy_log_t    phy_log             [$];
  int unsigned stop_requests = 0;
  logic        clk_req_seen = 1'b0;
  logic        phy_req_seen = 1'b0;

  always @(posedge cclk) begin
    if (rst_n && clk_req && !clk_req_seen && !clk_stop) clk_change_log.push_back(clk_sp);
    if (rst_n && clk_req && !clk_req_seen && clk_stop) stop_requests++;
    if (rst_n && phy_req[0] && !phy_req_seen) phy_log.push_back('{phy_req_type, phy_req_sp});
    clk_req_seen <= clk_req;
    phy_req_seen <= phy_req[0];
  end

  // EVENTS
  int unsigned switch_done_count = 0;
  int unsigned init_done_count = 0;
  int unsigned refused_count = 0;
  int unsigned step_event_count = 0;
  int unsigned switch_refused_count = 0;

  always @(posedge cclk) begin
    if (rst_n) begin
      if (ctrl_event.switch_refused) switch_refused_count++;
      if (ctrl_event.switch_done) switch_done_count++;
      if (ctrl_event.init_done) init_done_count++;
      if (ctrl_event.sw_cmd_refused) refused_count++;
      if (ctrl_event.step_down) step_event_count++;
    end
  end

  // EXPECTED COMMAND ORDER
  function automatic void expect_mrw(input int c, input int unsigned sp, input int phase,
                                     input string what);
    // phase: 0 every entry, 1 before, 2 after
    for (int unsigned n = 0; n < MRW_ENTRIES; n++) begin
      if (sp_mrw[sp][n].valid && (phase == 0 || sp_mrw[sp][n].after == (phase == 2))) begin
        if (issued[c].size() == 0) begin
          check(1'b0, $sformatf("%s: MRW %0d missing", what, n));
          return;
        end
        check(
            issued[c][0].cmd == CMD_MRW && issued[c][0].addr == sp_mrw[sp][n].addr
              && issued[c][0].data == sp_mrw[sp][n].data,
            $sformatf(
            "%s: expected MRW %0d (0x%02x 0x%02x), got %s",
            what,
            n,
            sp_mrw[sp][n].addr,
            sp_mrw[sp][n].data,
            issued[c][0].cmd.name()
            ));
        void'(issued[c].pop_front());
      end
    end
  endfunction

  function automatic void expect_cmd(input int c, input phy_cmd_e cmd, input string what);
    if (issued[c].size() == 0) begin
      check(1'b0, $sformatf("%s: %s missing", what, cmd.name()));
      return;
    end
    check(issued[c][0].cmd == cmd, $sformatf(
          "%s: expected %s, got %s", what, cmd.name(), issued[c][0].cmd.name()));
    void'(issued[c].pop_front());
  endfunction

  function automatic int unsigned mrw_delay_sum(input int unsigned sp, input int phase);
    int unsigned sum = 0;
    for (int unsigned n = 0; n < MRW_ENTRIES; n++) begin
      if (sp_mrw[sp][n].valid && (phase == 0 || sp_mrw[sp][n].after == (phase == 2))) begin
        sum += sp_mrw[sp][n].delay;
      end
    end
    return sum;
  endfunction

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge cclk);
  endtask

  `define WAIT_FOR(what, cond) \
    begin \
      int unsigned waited = 0; \
      while (!(cond) && waited < StepTimeout) begin \
        @(posedge cclk); \
        waited++; \
      end \
      check((cond), $sformatf("timed out waiting for %s", what)); \
    end

  task automatic send_cmd(input sw_op_e op, input int unsigned sp);
    @(posedge cclk);
    #1;
    sw_cmd_valid = 1'b1;
    sw_cmd       = '{op: op, sp: SP_W'(sp)};
    @(posedge cclk);
    #1;
    sw_cmd_valid = 1'b0;
  endtask

  // INITIALIZATION
  task automatic run_init(input int unsigned boot_sp);
    int unsigned inits;
    for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
    inits = init_done_count;
    wait_cycles(20);
    check(!ctrl_ready && table_req == 0 && phy_req == 0, "sequencer started without INIT_EN");
    #1;
    cfg.boot_sp = SP_W'(boot_sp);
    cfg.init_en = 1'b1;
    `WAIT_FOR("init table request", table_req === 1'b1)
    check(table_sp == boot_sp, "init copies a table other than BOOT_SP");
    `WAIT_FOR("PHY init request", phy_req[0] === 1'b1)
    check(phy_req_type == PHY_REQ_INIT && phy_req_sp == boot_sp, "PHY init request fields");
    `WAIT_FOR("controller ready", ctrl_ready === 1'b1)
    wait_cycles(2);
    check(clk_sp_now == boot_sp, "cclk not at the boot set point after init");
    check(cur_sp == boot_sp && timing == sp_timing[boot_sp], "boot table not active");
    check(init_done_count == inits + 1, "INIT_DONE event count");
    check(table_req == 0, "table request held after init");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      expect_mrw(c, boot_sp, 0, $sformatf("init ch%0d", c));
      expect_cmd(c, CMD_REFAB, $sformatf("init ch%0d", c));
      check(issued[c].size() == 0, $sformatf("init ch%0d: extra commands", c));
    end
  endtask

  // SWITCH
  function automatic void expect_switch_cmds(input int c, input int unsigned target,
                                             input string what);
    // A channel in power-down leaves it first
    if (issued[c].size() > 0 && issued[c][0].cmd == CMD_PDX) void'(issued[c].pop_front());
    expect_cmd(c, CMD_PREAB, what);
    expect_mrw(c, target, 1, what);
    expect_cmd(c, CMD_SRE, what);
    expect_cmd(c, CMD_SRX, what);
    expect_mrw(c, target, 2, what);
  endfunction

  longint overhead_max = 0;
  longint overhead_sum = 0;
  int unsigned switch_count = 0;

  task automatic run_switch(input int unsigned target, input bit drain, input bit by_step);
    longint      start_cycle;
    longint      waits;
    longint      hs_before;
    longint      settle_before;
    longint      overhead;
    int unsigned from_sp;
    int unsigned dones;
    string       what;
    from_sp = cur_sp;
    cfg.ref_settle = 5'($urandom_range(14) - 8);
    what = $sformatf(
        "switch %0d SP%0d->SP%0d %s%s",
        switch_count,
        from_sp,
        target,
        drain ? "drain" : "hold",
        by_step ? " step-down" : ""
    );
    for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
    #1;
    cfg.drain_mode = drain;
    traffic = 1'b1;
    wait_cycles($urandom_range(20, 2));
    dones = switch_done_count;
    hs_before = hs_latency;
    settle_before = settle_wait;
    if (by_step) begin
      @(posedge cclk);
      #1;
      step_down[$urandom_range(1)] = 1'b1;
      @(posedge cclk);
      #1;
      step_down = '0;
    end else begin
      send_cmd(SW_SWITCH, target);
    end
    `WAIT_FOR("admission stop", admit_stop === 1'b1)
    check(table_sp == target, $sformatf("%s: table of SP%0d copied", what, table_sp));
    check(hold == !drain, $sformatf("%s: hold output", what));
    check(switch_busy, $sformatf("%s: SWITCH_BUSY low", what));
    `WAIT_FOR("admission resume", admit_stop === 1'b0)
    traffic = 1'b0;
    wait_cycles(2);
    check(!hold && !switch_busy && table_req == 0, $sformatf("%s: not released", what));
    check(cur_sp == target && clk_sp_now == target && timing == sp_timing[target], $sformatf(
          "%s: new set point not active", what));
    check(switch_done_count == dones + 1, $sformatf("%s: SWITCH_DONE count", what));
    check(!switch_refused, $sformatf("%s: SWITCH_REFUSED set after a switch that ran", what));
    // Both channels wait together, so each command costs the longer wait.
    waits = 0;
    for (int i = 0; i < issued[0].size() && i < issued[1].size(); i++) begin
      waits += (issued[0][i].waited > issued[1][i].waited) ? issued[0][i].waited
          : issued[1][i].waited;
    end
    // Command order on both channels
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      string chan;
      chan = $sformatf("%s ch%0d", what, c);
      expect_switch_cmds(c, target, chan);
      check(issued[c].size() == 0, $sformatf("%s: extra commands", chan));
    end
    // Overhead: cycles from the stop (drain mode: the empty queues) to the
    // resume, less the modelled DRAM waits, MRW delays and handshake latencies.
    start_cycle = drain ? empty_cycle : stop_cycle;
    overhead = resume_cycle - start_cycle - waits
        - (hs_latency - hs_before) - (settle_wait - settle_before)
        - mrw_delay_sum(target, 1) - mrw_delay_sum(target, 2);
    check(overhead <= OverheadLimit, $sformatf(
          "%s: overhead %0d cycles above %0d", what, overhead, OverheadLimit));
    if (overhead > overhead_max) overhead_max = overhead;
    overhead_sum += overhead;
    switch_count++;
    $display("%s: overhead %0d cycles", what, overhead);
  endtask

  // POWER STATES
  function automatic bit only_cmds(input int c, input phy_cmd_e a, input phy_cmd_e b);
    foreach (issued[c][i]) begin
      if (issued[c][i].cmd != a && issued[c][i].cmd != b) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Walks the command log of a channel in power-down tests. PDE and PDX
  // alternate, REFpb comes only outside power-down, and an entry follows the
  // last REFpb by PD_IDLE cycles at least. The log may start in power-down.
  function automatic void check_pd_log(input int c, input string what);
    bit     down;
    down = (issued[c].size() > 0) && (issued[c][0].cmd == CMD_PDX);
    foreach (issued[c][i]) begin
      unique case (issued[c][i].cmd)
        CMD_PDE: begin
          check(!down, $sformatf("%s ch%0d: PDE in power-down", what, c));
          down = 1'b1;
        end
        CMD_PDX: begin
          check(down, $sformatf("%s ch%0d: PDX outside power-down", what, c));
          down = 1'b0;
        end
        CMD_REFPB: ;
        CMD_PREAB: check(!down, $sformatf("%s ch%0d: PREAB in power-down", what, c));
        default:
        check(1'b0, $sformatf("%s ch%0d: %s in a power-down test", what, c, issued[c][i].cmd.name()
              ));
      endcase
    end
  endfunction

  function automatic int unsigned count_cmd(input int c, input phy_cmd_e cmd);
    int unsigned n = 0;
    foreach (issued[c][i]) if (issued[c][i].cmd == cmd) n++;
    return n;
  endfunction

  task automatic pd_setup(input int unsigned pd_idle);
    for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
    #1;
    q_empty = '1;
    inflight = '0;
    ports_idle = 1'b1;
    ref_model_on = 1'b1;
    cfg.pd_idle = 16'(pd_idle);
  endtask

  task automatic pd_teardown();
    `WAIT_FOR("power-down", power_down === 2'b11)
    #1;
    ports_idle   = 1'b0;
    ref_model_on = 1'b0;
    cfg.pd_idle  = 16'd0;
    `WAIT_FOR("power-down exit", power_down === 2'b00)
    wait_cycles(t_xp + 2);
    for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
  endtask

  // LONG IDLE IN POWER-DOWN
  // Each refresh interval brings an exit, the REFpb and a new entry after
  // PD_IDLE cycles.
  task automatic test_pd_refresh();
    int unsigned intervals;
    int unsigned issued_before[NUM_CHANNELS];
    intervals = $urandom_range(10, 6);
    pd_setup($urandom_range(timing.t_refipb / 2, 1));
    `WAIT_FOR("power-down", power_down === 2'b11)
    for (int c = 0; c < NUM_CHANNELS; c++) issued_before[c] = ref_issued[c];
    wait_cycles(intervals * timing.t_refipb);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check_pd_log(c, "long power-down");
      check(ref_issued[c] - issued_before[c] >= intervals - 1, $sformatf(
            "ch%0d: %0d REFpb in %0d refresh intervals",
            c,
            ref_issued[c] - issued_before[c],
            intervals
            ));
      check(count_cmd(c, CMD_PDE) >= intervals, $sformatf(
            "ch%0d: %0d PDE in %0d refresh intervals", c, count_cmd(c, CMD_PDE), intervals));
    end
    $display("%0t: long power-down, %0d intervals of %0d cycles, PD_IDLE %0d, PDE %0d %0d", $time,
             intervals, timing.t_refipb, cfg.pd_idle, count_cmd(0, CMD_PDE), count_cmd(1, CMD_PDE));
    pd_teardown();
  endtask

  // RE-ENTRY WITH OPEN BANKS
  // PD_IDLE above tREFIpb and every bank left open: one PREAB half-way
  // through the idle time, PDE at PD_IDLE, and after that a new PDE as soon
  // as each due REFpb has gone.
  localparam int unsigned ReentryMax = 48;  // tXP, injection waits and the REFpb

  task automatic test_pd_reentry();
    int unsigned intervals;
    int unsigned pd_idle;
    longint      start;
    int          first_pde;
    intervals = $urandom_range(8, 5);
    pd_idle = timing.t_refipb + $urandom_range(timing.t_refipb, 1);
    #1;
    banks_idle = '0;
    pd_setup(pd_idle);
    start = cycle;
    `WAIT_FOR("power-down", power_down === 2'b11)
    wait_cycles(intervals * timing.t_refipb);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check_pd_log(c, "re-entry");
      check(count_cmd(c, CMD_PREAB) == 1, $sformatf(
            "ch%0d: %0d PREAB in one idle stretch", c, count_cmd(c, CMD_PREAB)));
      first_pde = -1;
      foreach (issued[c][i]) begin
        if (issued[c][i].cmd == CMD_PREAB) begin
          check(issued[c][i].cycle - start >= longint'(pd_idle / 2), $sformatf(
                "ch%0d: PREAB %0d cycles into the idle time, PD_IDLE %0d", c,
                issued[c][i].cycle - start, pd_idle));
        end
        if (issued[c][i].cmd == CMD_PDE && first_pde < 0) first_pde = i;
        if (first_pde >= 0 && issued[c][i].cmd == CMD_REFPB && i + 1 < issued[c].size()) begin
          check(issued[c][i+1].cmd == CMD_PDE && issued[c][i+1].cycle - issued[c][i].cycle
                <= ReentryMax, $sformatf("ch%0d: no PDE within %0d cycles of a REFpb", c,
                ReentryMax));
        end
      end
      check(count_cmd(c, CMD_PDE) >= intervals - 1, $sformatf(
            "ch%0d: %0d PDE in %0d refresh intervals, PD_IDLE %0d", c, count_cmd(c, CMD_PDE),
            intervals, pd_idle));
    end
    $display("%0t: re-entry, %0d intervals of %0d cycles, PD_IDLE %0d, PDE %0d %0d", $time,
             intervals, timing.t_refipb, pd_idle, count_cmd(0, CMD_PDE), count_cmd(1, CMD_PDE));
    pd_teardown();
    #1;
    banks_idle = '1;
  endtask

  task automatic test_power_down();
    pd_setup(20);
    `WAIT_FOR("power-down", power_down === 2'b11)
    wait_cycles(3 * timing.t_refipb + 60);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check(count_cmd(c, CMD_PDE) >= 3, $sformatf(
            "ch%0d: %0d PDE in three refresh intervals", c, count_cmd(c, CMD_PDE)));
      check_pd_log(c, "power-down");
    end
    // A request on one channel wakes only that channel, so every exit of
    // the other one in that time is followed by its REFpb.
    `WAIT_FOR("power-down", power_down === 2'b11)
    begin
      int unsigned waited;
      int unsigned mark;
      longint      limit;
      mark = issued[1].size();
      #1;
      q_empty[0] = 1'b0;
      waited = 0;
      while (power_down[0] && waited < 40 + t_cke) begin
        @(posedge cclk);
        waited++;
      end
      check(!power_down[0], "channel 0 stayed in power-down with a request");
      wait_cycles(20);
      // Exits up to here must be followed by their REFpb after tXP
      limit = cycle;
      wait_cycles(t_xp + 40);
      for (int i = mark; i < issued[1].size(); i++) begin
        if (issued[1][i].cmd == CMD_PDX && issued[1][i].cycle < limit) begin
          check(i + 1 < issued[1].size() && issued[1][i+1].cmd == CMD_REFPB,
                "channel 1 left power-down on a channel 0 request");
        end
      end
    end
    #1;
    q_empty[0] = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) check_pd_log(c, "power-down request");
    // A switch takes both channels out first
    `WAIT_FOR("power-down", power_down === 2'b11)
    #1;
    ref_model_on = 1'b0;
    ports_idle   = 1'b0;
    cfg.pd_idle  = 16'd0;
    for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
    run_switch((cur_sp == SP0) ? 1 : 0, 1'b0, 1'b0);
  endtask

  // RACES AT POWER-DOWN ENTRY AND EXIT
  // A request or a due refresh reaches the sequencer in the cycle the PDE or
  // the PDX is taken, or while tCKE or tXP runs. The channel must come out
  // (or stay out) and the refresh must be issued, with the model's tCKE and
  // tXP kept by holding each command until it is taken.
  typedef enum int {
    RACE_PDE,
    RACE_CKE,
    RACE_PDX,
    RACE_XP
  } race_at_e;

  task automatic wait_race_point(input int c, input race_at_e at);
    int unsigned waited = 0;
    forever begin
      @(negedge cclk);
      waited++;
      if (waited > StepTimeout) begin
        check(1'b0, $sformatf("race ch%0d: point %s never reached", c, at.name()));
        return;
      end
      unique case (at)
        RACE_PDE: if (inj_valid[c] && inj_ready[c] && inj_cmd[c].cmd == CMD_PDE) return;
        RACE_PDX: if (inj_valid[c] && inj_ready[c] && inj_cmd[c].cmd == CMD_PDX) return;
        RACE_CKE: if (in_pd[c] && hold_off[c] > 1 && $urandom_range(1)) return;
        default:  if (in_xp[c] && hold_off[c] > 1 && $urandom_range(1)) return;
      endcase
    end
  endtask

  task automatic pd_race(input int c, input race_at_e at, input bit by_refresh);
    string       what;
    longint      start;
    int unsigned refs;
    int unsigned held;
    int unsigned waited;
    int unsigned mark;
    what = $sformatf("race ch%0d %s at %s", c, by_refresh ? "refresh" : "request", at.name());
    `WAIT_FOR("power-down", power_down[c] === 1'b1)
    wait_race_point(c, at);
    start = cycle;
    refs  = ref_issued[c];
    mark  = issued[c].size();
    if (by_refresh) force_ref_req[c]++;
    else q_empty[c] = 1'b0;
    held   = $urandom_range(60, 20);
    waited = 0;
    if (by_refresh) begin
      while ((ref_credit[c] != 0 || force_ref_req[c] != force_ref_done[c])
             && waited < 60 + t_cke + t_xp) begin
        @(posedge cclk);
        waited++;
      end
      check(ref_credit[c] == 0 && ref_issued[c] > refs, $sformatf(
            "%s: refresh still due after %0d cycles", what, waited));
    end else begin
      // The channel leaves within the command waits and stays out. A PDE
      // taken in the cycle of the request shows only after that cycle.
      @(posedge cclk);
      #1;
      while (power_down[c] && waited < 40 + t_cke) begin
        @(posedge cclk);
        #1;
        waited++;
      end
      check(!power_down[c], $sformatf("%s: channel left in power-down", what));
      repeat (held) begin
        @(posedge cclk);
        #1;
        check(!power_down[c], $sformatf("%s: power-down with a request", what));
      end
      for (int i = mark; i < issued[c].size(); i++) begin
        if (issued[c][i].cmd == CMD_PDE) begin
          check(issued[c][i].cycle <= start, $sformatf(
                "%s: PDE %0d cycles after the request", what, issued[c][i].cycle - start));
        end
      end
      #1;
      q_empty[c] = 1'b1;
    end
    check_pd_log(c, what);
    $display("%0t: %s done", $time, what);
  endtask

  // Every point with both kinds, twice, then once more with a new PD_IDLE
  // from a fresh log.
  task automatic test_pd_race();
    pd_setup($urandom_range(12, 3));
    for (int n = 0; n < 24; n++) begin
      if (n == 16) begin
        `WAIT_FOR("power-down", power_down === 2'b11)
        #1;
        cfg.pd_idle = 16'($urandom_range(12, 1));
        for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
      end
      pd_race($urandom_range(1), race_at_e'((n / 2) % 4), n[0] ^ (n >= 16));
    end
    pd_teardown();
  endtask

  task automatic test_self_refresh_command();
    int unsigned stops;
    for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
    #1;
    ports_idle = 1'b1;
    traffic = 1'b1;
    wait_cycles(10);
    stops = clk_stops;
    send_cmd(SW_SR_ENTER, 0);
    `WAIT_FOR("self-refresh", sr_state === 1'b1)
    #1;
    traffic = 1'b0;
    // cclk stops here, so the wait is on the model and not on clock edges
    wait (clk_stops > stops);
    check(!ctrl_ready || admit_stop, "admission open in self-refresh");
    // A configuration transfer wakes cclk, the device stays in self-refresh
    // Waits are in time because cclk may be stopped.
    #1;
    bench_wake = 1'b1;
    #(200_000);
    bench_wake = 1'b0;
    #(500_000);
    check(sr_state, "self-refresh left without a reason");
    check(clk_stops > stops + 1, "cclk not stopped again after a wake without a reason");
    #1;
    bench_wake = 1'b1;
    send_cmd(SW_SR_EXIT, 0);
    `WAIT_FOR("self-refresh exit", sr_state === 1'b0)
    `WAIT_FOR("admission", admit_stop === 1'b0)
    #1;
    bench_wake = 1'b0;
    ports_idle = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      expect_cmd(c, CMD_PREAB, $sformatf("self-refresh ch%0d", c));
      expect_cmd(c, CMD_SRE, $sformatf("self-refresh ch%0d", c));
      expect_cmd(c, CMD_SRX, $sformatf("self-refresh ch%0d", c));
      check(issued[c].size() == 0, $sformatf("self-refresh ch%0d: extra commands", c));
    end
    check(clk_sp_now == cur_sp, "self-refresh changed the rate");
    check(!clk_stop && !clk_req, "clock stop request left up");
  endtask

  task automatic test_self_refresh_idle();
    int unsigned stops;
    for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
    #1;
    q_empty = '1;
    inflight = '0;
    ports_idle = 1'b1;
    cfg.pd_idle = 16'd10;
    cfg.sr_idle = 24'd300;
    stops = clk_stops;
    // cclk stops here, so the wait is on the model and not on clock edges
    wait (clk_stops > stops);
    check(sr_state && power_down == '0, "idle self-refresh state");
    // Port activity raises wake and ends self-refresh
    #(100_000);
    ports_idle = 1'b0;
    `WAIT_FOR("self-refresh exit", sr_state === 1'b0)
    `WAIT_FOR("admission", admit_stop === 1'b0)
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      while (issued[c].size() > 0 && issued[c][0].cmd inside {CMD_PDE, CMD_PDX}) begin
        void'(issued[c].pop_front());
      end
      expect_cmd(c, CMD_PREAB, $sformatf("idle self-refresh ch%0d", c));
      expect_cmd(c, CMD_SRE, $sformatf("idle self-refresh ch%0d", c));
      expect_cmd(c, CMD_SRX, $sformatf("idle self-refresh ch%0d", c));
      check(issued[c].size() == 0, $sformatf("idle self-refresh ch%0d: extra commands", c));
    end
    #1;
    cfg.pd_idle = 16'd0;
    cfg.sr_idle = 24'd0;
  endtask

  // STEP-DOWN AGAINST A QUEUED SWITCH
  // Both requests arrive after the first switch has reached its set point and
  // before it resumes, so they are pending together when it ends. The slow
  // PHY release keeps that window wide.
  task automatic wait_switches_end();
    int unsigned calm = 0;
    int unsigned waited = 0;
    while (calm < 200 && waited < 8 * StepTimeout) begin
      @(posedge cclk);
      waited++;
      calm = (switch_busy || table_req || admit_stop) ? 0 : calm + 1;
    end
    check(calm >= 200, "switches did not settle");
  endtask

  task automatic run_step_race(input int unsigned first, input int unsigned sw_target,
                               input int unsigned expected[$]);
    string what;
    what = $sformatf("step-down with SP%0d queued after a switch to SP%0d", sw_target, first);
    if (cur_sp == first) run_switch((first == SP0) ? 1 : 0, 1'b0, 1'b0);
    #1;
    cfg.auto_step_down = 1'b1;
    phy_delay_min = 30;
    phy_delay_max = 40;
    clk_change_log.delete();
    send_cmd(SW_SWITCH, first);
    `WAIT_FOR("first set point", (cur_sp == first) && switch_busy)
    send_cmd(SW_SWITCH, sw_target);
    #1;
    step_down[$urandom_range(1)] = 1'b1;
    @(posedge cclk);
    #1;
    step_down = '0;
    check(switch_busy && admit_stop, $sformatf("%s: first switch ended before both arrived", what));
    wait_switches_end();
    check(clk_change_log.size() == expected.size(), $sformatf(
          "%s: clock changes to %p, expected %p", what, clk_change_log, expected));
    foreach (expected[i]) begin
      if (i < clk_change_log.size()) begin
        check(
            clk_change_log[i] == expected[i], $sformatf(
            "%s: clock change %0d to SP%0d, expected SP%0d", what, i, clk_change_log[i], expected[i]
            ));
      end
    end
    check(cur_sp == expected[$] && clk_sp_now == expected[$] && timing == sp_timing[expected[$]],
          $sformatf("%s: final set point", what));
    #1;
    cfg.auto_step_down = 1'b0;
    phy_delay_min = 1;
    phy_delay_max = 8;
  endtask

  task automatic test_step_order();
    // A switch to a higher rate waits for the step-down
    run_step_race(1, 0, '{1, 2, 0});
    // A switch below the step-down target replaces it, and SP2 is the floor
    run_step_race(0, 2, '{0, 2});
  endtask

  // A switch to the step-down target replaces it
  task automatic test_step_same_target();
    run_step_race(0, 1, '{0, 1});
    run_step_before_ack();
  endtask

  // A step-down requested at SP0 while a switch to SP1 runs is dropped once
  // that switch has reached SP1.
  task automatic run_step_before_ack();
    string what;
    what = "step-down at SP0 during a switch to SP1";
    if (cur_sp != SP0) run_switch(0, 1'b0, 1'b0);
    #1;
    cfg.auto_step_down = 1'b1;
    phy_delay_min = 30;
    phy_delay_max = 40;
    clk_change_log.delete();
    send_cmd(SW_SWITCH, 1);
    `WAIT_FOR("switch busy", switch_busy === 1'b1)
    check(cur_sp == SP0, $sformatf("%s: set point changed before the step-down", what));
    #1;
    step_down[$urandom_range(1)] = 1'b1;
    @(posedge cclk);
    #1;
    step_down = '0;
    wait_switches_end();
    check(clk_change_log.size() == 1 && clk_change_log[0] == 1, $sformatf(
          "%s: clock changes to %p, expected '{1}", what, clk_change_log));
    check(cur_sp == SP1 && clk_sp_now == SP1 && timing == sp_timing[SP1], $sformatf(
          "%s: final set point SP%0d", what, cur_sp));
    #1;
    cfg.auto_step_down = 1'b0;
    phy_delay_min = 1;
    phy_delay_max = 8;
  endtask

  // A step-down requested at SP1 while a switch to SP0 runs keeps its target
  // of SP2, one below the set point of the request. It is served after that
  // switch as one switch from SP0 to SP2, with no stop at SP1.
  task automatic test_step_fixed_target();
    string what;
    what = "step-down at SP1 during a switch to SP0";
    if (cur_sp != SP1) run_switch(1, 1'b0, 1'b0);
    #1;
    cfg.auto_step_down = 1'b1;
    phy_delay_min = 30;
    phy_delay_max = 40;
    clk_change_log.delete();
    send_cmd(SW_SWITCH, 0);
    `WAIT_FOR("switch busy", switch_busy === 1'b1)
    #1;
    step_down[$urandom_range(1)] = 1'b1;
    @(posedge cclk);
    #1;
    step_down = '0;
    check(cur_sp == SP1 && switch_busy, $sformatf("%s: switch ended before the step-down", what));
    wait_switches_end();
    check(clk_change_log.size() == 2 && clk_change_log[0] == 0 && clk_change_log[1] == 2,
          $sformatf("%s: clock changes to %p, expected '{0, 2}", what, clk_change_log));
    check(cur_sp == SP2 && clk_sp_now == SP2 && timing == sp_timing[SP2], $sformatf(
          "%s: final set point SP%0d", what, cur_sp));
    #1;
    cfg.auto_step_down = 1'b0;
    phy_delay_min = 1;
    phy_delay_max = 8;
  endtask

  // ERROR EVENTS AT THE FLOOR
  // Every window over the threshold raises one STEP_DOWN event, whether or
  // not the step is taken. At SP2 no switch may start, and above it none may
  // start with AUTO_STEP_DOWN clear.
  task automatic test_step_floor_events();
    int unsigned events;
    int unsigned dones;
    int unsigned windows;
    int unsigned target;
    bit          started;
    string       what;
    for (int unsigned phase = 0; phase < 3; phase++) begin
      target = (phase < 2) ? SP2 : SP1;
      if (cur_sp != target) run_switch(target, 1'b0, 1'b0);
      #1;
      cfg.auto_step_down = (phase == 1);
      what = $sformatf("SP%0d, AUTO_STEP_DOWN %0d", target, cfg.auto_step_down);
      events = step_event_count;
      dones = switch_done_count;
      windows = $urandom_range(8, 3);
      started = 1'b0;
      for (int unsigned w = 0; w < windows; w++) begin
        @(posedge cclk);
        #1;
        step_down = ($urandom_range(2) == 0) ? 2'b11 : NUM_CHANNELS'(1 << $urandom_range(1));
        @(posedge cclk);
        #1;
        step_down = '0;
        repeat ($urandom_range(
            40, 5
        )) begin
          @(posedge cclk);
          if (switch_busy || table_req || admit_stop) started = 1'b1;
        end
      end
      check(step_event_count == events + windows, $sformatf(
            "%s: %0d STEP_DOWN events for %0d windows over the threshold",
            what,
            step_event_count - events,
            windows
            ));
      check(!started && switch_done_count == dones && cur_sp == target, $sformatf(
            "%s: a switch started", what));
    end
    #1;
    cfg.auto_step_down = 1'b0;
  endtask

  // PORT RESET WITH CCLK STOPPED
  // The port reset request raises wake, cclk runs, and the device stays in
  // self-refresh until the reset handshake is over. The clock then stops
  // again, and a later exit command still works.
  task automatic test_sr_port_reset();
    int unsigned stops;
    for (int round = 0; round < 3; round++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
      #1;
      ports_idle = 1'b1;
      stops = clk_stops;
      send_cmd(SW_SR_ENTER, 0);
      `WAIT_FOR("self-refresh", sr_state === 1'b1)
      wait (clk_stops > stops);
      #($urandom_range(100_000, 1_000));
      check(!cclk_run, "cclk running before the port reset");
      stops = clk_stops;
      port_reset_busy = 1'b1;
      wait (cclk_run);
      repeat ($urandom_range(
          300, 20
      )) begin
        @(posedge cclk);
        check(sr_state, "self-refresh left during a port reset");
      end
      #1;
      port_reset_busy = 1'b0;
      wait (clk_stops > stops);
      check(sr_state, "self-refresh left after the port reset");
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        expect_cmd(c, CMD_PREAB, $sformatf("port reset %0d ch%0d", round, c));
        expect_cmd(c, CMD_SRE, $sformatf("port reset %0d ch%0d", round, c));
        check(issued[c].size() == 0, $sformatf(
              "port reset %0d ch%0d: %0d commands in self-refresh", round, c, issued[c].size()));
      end
      // A port reset that ends while an exit is asked for
      #1;
      bench_wake = 1'b1;
      if (round == 2) port_reset_busy = 1'b1;
      send_cmd(SW_SR_EXIT, 0);
      `WAIT_FOR("self-refresh exit", sr_state === 1'b0)
      `WAIT_FOR("admission", admit_stop === 1'b0)
      #1;
      port_reset_busy = 1'b0;
      bench_wake = 1'b0;
      ports_idle = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        expect_cmd(c, CMD_SRX, $sformatf("port reset %0d ch%0d", round, c));
        check(issued[c].size() == 0, $sformatf("port reset %0d ch%0d: extra commands", round, c));
      end
      wait_cycles($urandom_range(20, 1));
    end
  endtask

  // STATUS COPY BEFORE THE CLOCK STOP
  // The stop request waits while the status copy is busy. An exit command in
  // that wait leaves self-refresh with no stop at all.
  task automatic test_sr_status_hold();
    int unsigned stops;
    status_model = 1'b1;
    for (int round = 0; round < 3; round++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
      #1;
      ports_idle  = 1'b1;
      status_hold = 1'b1;
      stops       = clk_stops;
      send_cmd(SW_SR_ENTER, 0);
      `WAIT_FOR("self-refresh", sr_state === 1'b1)
      repeat ($urandom_range(
          200, 5
      )) begin
        @(posedge cclk);
        check(cclk_run && (clk_stops == stops) && !clk_req, $sformatf(
              "round %0d: clock stop asked for while the status copy is busy", round));
      end
      if (round == 1) begin
        send_cmd(SW_SR_EXIT, 0);
        `WAIT_FOR("self-refresh exit", sr_state === 1'b0)
        check(clk_stops == stops, "clock stopped before an exit in the status wait");
        #1;
        status_hold = 1'b0;
      end else begin
        #1;
        status_hold = 1'b0;
        wait (clk_stops > stops);
        check(sr_shown === 1'b1, $sformatf("round %0d: clock stopped before SELF_REFRESH", round));
        #1;
        bench_wake = 1'b1;
        send_cmd(SW_SR_EXIT, 0);
        `WAIT_FOR("self-refresh exit", sr_state === 1'b0)
      end
      `WAIT_FOR("admission", admit_stop === 1'b0)
      #1;
      bench_wake = 1'b0;
      ports_idle = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        expect_cmd(c, CMD_PREAB, $sformatf("status hold %0d ch%0d", round, c));
        expect_cmd(c, CMD_SRE, $sformatf("status hold %0d ch%0d", round, c));
        expect_cmd(c, CMD_SRX, $sformatf("status hold %0d ch%0d", round, c));
        check(issued[c].size() == 0, $sformatf("status hold %0d ch%0d: extra commands", round, c));
      end
      wait_cycles($urandom_range(60, 45));
    end
    status_model = 1'b0;
  endtask

  // COMMANDS DURING THE SELF-REFRESH ENTRY
  // From the entry being taken until its SRX, the sequencer counts as in
  // self-refresh: an entry command is refused and an exit command is taken.
  // The exit follows the SRE with no clock stop request, even with the status
  // copy never busy, because nothing but the command would wake cclk. One
  // channel queue stays busy to hold the entry in its quiet wait.
  bit stop_asked = 1'b0;

  always @(posedge cclk) if (rst_n && clk_req && clk_stop) stop_asked <= 1'b1;

  task automatic test_sr_entry_window();
    int unsigned stops;
    int unsigned refused;
    bit          exited;
    int unsigned waited;
    for (int unsigned round = 0; round < 4; round++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
      #1;
      ports_idle = 1'b1;
      q_empty[1] = 1'b0;
      stop_asked = 1'b0;
      stops      = clk_stops;
      refused    = refused_count;
      send_cmd(SW_SR_ENTER, 0);
      `WAIT_FOR("self-refresh entry", admit_stop === 1'b1)
      wait_cycles($urandom_range(20, 2));
      check(!sr_state, $sformatf("round %0d: SRE before the queue emptied", round));
      if (round[0]) begin
        send_cmd(SW_SR_ENTER, 0);
        wait_cycles(2);
        check(refused_count == refused + 1, $sformatf(
              "round %0d: entry command in the entry not refused", round));
      end
      if (round < 2) send_cmd(SW_SR_EXIT, 0);
      #1;
      q_empty[1] = 1'b1;
      // The quiet wait ends at the next edge, and the SRE needs the settle,
      // PREAB and SRE steps after it, so this exit still lands before the SRE.
      if (round >= 2) begin
        wait_cycles(round - 2);
        send_cmd(SW_SR_EXIT, 0);
        check(!sr_state, $sformatf("round %0d: SRE before the late exit command", round));
      end
      // Polled in time, because a clock stop would leave no edge to count
      waited = 0;
      while (admit_stop !== 1'b0 && waited < StepTimeout) begin
        #(12_500);
        waited++;
      end
      exited = (admit_stop === 1'b0) && (sr_state === 1'b0);
      check(exited, $sformatf("round %0d: exit command taken in the entry not carried out",
                              round));
      check(!stop_asked && clk_stops == stops, $sformatf(
            "round %0d: clock stop asked for with an exit command waiting", round));
      check(refused_count == refused + round[0], $sformatf(
            "round %0d: %0d commands refused, expected %0d", round, refused_count - refused,
            round[0]));
      if (!exited) begin
        #1;
        bench_wake = 1'b1;
        `WAIT_FOR("admission", admit_stop === 1'b0)
        #1;
        bench_wake = 1'b0;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        expect_cmd(c, CMD_PREAB, $sformatf("entry window %0d ch%0d", round, c));
        expect_cmd(c, CMD_SRE, $sformatf("entry window %0d ch%0d", round, c));
        expect_cmd(c, CMD_SRX, $sformatf("entry window %0d ch%0d", round, c));
        check(issued[c].size() == 0, $sformatf("entry window %0d ch%0d: extra commands", round, c));
      end

      // Once the SRX is issued, an exit is refused again
      refused = refused_count;
      send_cmd(SW_SR_EXIT, 0);
      wait_cycles(2);
      check(refused_count == refused + 1, $sformatf(
            "round %0d: exit command after the exit not refused", round));
      #1;
      ports_idle = 1'b0;
      wait_cycles($urandom_range(20, 1));
    end
  endtask

  // SWITCH AFTER A SOFTWARE SELF-REFRESH
  task automatic check_switch_handshakes(input string what);
    int unsigned stops;
    int unsigned target;
    stops  = clk_stops;
    target = (cur_sp == SP2) ? 0 : cur_sp + 1;
    phy_log.delete();
    clk_change_log.delete();
    run_switch(target, $urandom_range(1), 1'b0);
    check(phy_log.size() == 1, $sformatf("%s: %0d PHY requests", what, phy_log.size()));
    if (phy_log.size() > 0) begin
      check(phy_log[0].kind == PHY_REQ_FREQ && phy_log[0].sp == target, $sformatf(
            "%s: PHY request %s SP%0d", what, phy_log[0].kind.name(), phy_log[0].sp));
    end
    check(clk_change_log.size() == 1 && clk_change_log[0] == target, $sformatf(
          "%s: no rate change request to SP%0d", what, target));
    check(clk_stops == stops, $sformatf("%s: clock stopped", what));
  endtask

  task automatic test_sr_command_switch();
    int unsigned stops;
    for (int unsigned round = 0; round < 2; round++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
      #1;
      ports_idle = 1'b1;
      stops = clk_stops;
      send_cmd(SW_SR_ENTER, 0);
      `WAIT_FOR("self-refresh", sr_state === 1'b1)
      // cclk stops here, so the exit command is sent with wake held
      wait (clk_stops > stops);
      #1;
      bench_wake = 1'b1;
      send_cmd(SW_SR_EXIT, 0);
      `WAIT_FOR("self-refresh exit", sr_state === 1'b0)
      `WAIT_FOR("admission", admit_stop === 1'b0)
      #1;
      bench_wake = 1'b0;
      ports_idle = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        expect_cmd(c, CMD_PREAB, $sformatf("self-refresh %0d ch%0d", round, c));
        expect_cmd(c, CMD_SRE, $sformatf("self-refresh %0d ch%0d", round, c));
        expect_cmd(c, CMD_SRX, $sformatf("self-refresh %0d ch%0d", round, c));
      end
      wait_cycles($urandom_range(20, 1));
      check_switch_handshakes($sformatf("switch after self-refresh %0d", round));
    end
  endtask

  // EXIT REASON AT THE CLOCK STOP
  // An exit command, a switch or a step-down reaches the sequencer while its
  // clock stop request is up, at the first request of an entry and at the
  // request that follows a port-reset wake. A command is written 0 to 28 ns
  // after the request rises or at the acknowledge. bench_wake stands for the
  // pclk command flag and falls as soon as the command is taken, which is
  // earlier than the register block lets it fall. The exit reason must then
  // keep wake high by itself, so that cclk runs again and SRX follows.
  typedef enum int unsigned {
    REASON_EXIT,
    REASON_SWITCH,
    REASON_STEP
  } sr_reason_e;

  // Polled in time, because a clock stop would leave no edge to count
  task automatic wait_sr_exit_in_time(output bit exited, output bit stopped_unwoken);
    int unsigned waited = 0;
    stopped_unwoken = 1'b0;
    while (sr_state !== 1'b0 && waited < StepTimeout) begin
      #(12_500);
      waited++;
      if (!cclk_run && wake !== 1'b1) stopped_unwoken = 1'b1;
    end
    exited = (sr_state === 1'b0);
  endtask

  task automatic run_sr_reason(input sr_reason_e reason, input bit after_reset);
    int unsigned stops;
    int unsigned requests;
    int unsigned refused;
    int unsigned dones;
    int unsigned from_sp;
    int unsigned target;
    bit          at_ack;
    bit          exited;
    bit          stopped_unwoken;
    string       what;
    if (reason == REASON_STEP && cur_sp == SP2) run_switch($urandom_range(1), 1'b0, 1'b0);
    from_sp = cur_sp;
    target = (reason == REASON_STEP) ? from_sp + 1 : (from_sp + $urandom_range(2, 1)) % 3;
    at_ack = (reason != REASON_STEP) && ($urandom_range(1) == 1);
    unique case (reason)
      REASON_EXIT: what = "exit command";
      REASON_SWITCH: what = $sformatf("switch to SP%0d", target);
      default: what = $sformatf("step-down to SP%0d", target);
    endcase
    if (after_reset) what = {what, " after a port-reset wake"};
    else what = {what, " at the first stop request"};
    if (at_ack) what = {what, ", at the acknowledge"};
    for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
    #1;
    ports_idle = 1'b1;
    cfg.auto_step_down = (reason == REASON_STEP);
    stops = clk_stops;
    send_cmd(SW_SR_ENTER, 0);
    `WAIT_FOR("self-refresh", sr_state === 1'b1)
    if (after_reset) begin
      wait (clk_stops > stops);
      #($urandom_range(100_000, 1_000));
      port_reset_busy = 1'b1;
      wait (cclk_run);
      `WAIT_FOR("end of the first stop handshake", clk_req === 1'b0 && clk_ack === 1'b0)
      wait_cycles($urandom_range(50, 1));
      #1;
      port_reset_busy = 1'b0;
    end
    requests = stop_requests;
    `WAIT_FOR("clock stop request", clk_req === 1'b1 && clk_stop === 1'b1)
    refused = refused_count;
    dones   = switch_done_count;

    // Exit reason with the request up
    if (reason == REASON_STEP) begin
      wait_cycles($urandom_range(1));
      @(posedge cclk);
      #1;
      step_down[$urandom_range(1)] = 1'b1;
      @(posedge cclk);
      #1;
      step_down = '0;
    end else begin
      if (at_ack) wait (clk_ack === 1'b1);
      else #($urandom_range(28_000));
      bench_wake = 1'b1;
      send_cmd((reason == REASON_EXIT) ? SW_SR_EXIT : SW_SWITCH, target);
      bench_wake = 1'b0;
    end

    wait_sr_exit_in_time(exited, stopped_unwoken);
    check(!stopped_unwoken, $sformatf("%s: cclk stopped with wake low", what));
    check(exited, $sformatf("%s: no SRX", what));
    if (!exited) begin
      bench_wake = 1'b1;
      `WAIT_FOR("self-refresh exit with wake held", sr_state === 1'b0)
      #1;
      bench_wake = 1'b0;
    end

    // The command served after the SRX
    if (reason != REASON_EXIT) begin
      `WAIT_FOR("switch done", switch_done_count != dones)
    end
    `WAIT_FOR("admission", admit_stop === 1'b0)
    wait_cycles(2);
    check(stop_requests == requests + 1, $sformatf(
          "%s: %0d clock stop requests, expected one", what, stop_requests - requests));
    check(refused_count == refused, $sformatf("%s: command refused", what));
    if (reason == REASON_EXIT) begin
      check(cur_sp == from_sp && switch_done_count == dones, $sformatf(
            "%s: set point SP%0d after the exit", what, cur_sp));
    end else begin
      check(switch_done_count == dones + 1, $sformatf("%s: SWITCH_DONE count", what));
      check(cur_sp == target && clk_sp_now == target && timing == sp_timing[target], $sformatf(
            "%s: SP%0d active, SP%0d expected", what, cur_sp, target));
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      string chan;
      chan = $sformatf("%s ch%0d", what, c);
      expect_cmd(c, CMD_PREAB, chan);
      expect_cmd(c, CMD_SRE, chan);
      expect_cmd(c, CMD_SRX, chan);
      if (reason != REASON_EXIT) expect_switch_cmds(c, target, chan);
      check(issued[c].size() == 0, $sformatf("%s: extra commands", chan));
    end
    $display("%0t: %s done", $time, what);
    #1;
    cfg.auto_step_down = 1'b0;
    ports_idle = 1'b0;
    wait_cycles($urandom_range(20, 1));
  endtask

  task automatic test_sr_stop_wake();
    run_sr_reason(REASON_EXIT, 1'b0);
    run_sr_reason(REASON_SWITCH, 1'b0);
    run_sr_reason(REASON_STEP, 1'b0);
    run_sr_reason(sr_reason_e'($urandom_range(2)), 1'b1);
  endtask

  // SELF-REFRESH IDLE COUNT
  // Activity of one kind comes back before SR_IDLE idle cycles have passed,
  // so the count restarts each time and no entry may start.
  task automatic activity_pulse();
    int unsigned kind;
    int unsigned c;
    kind = $urandom_range(2);
    c = $urandom_range(1);
    #1;
    unique case (kind)
      0: ports_idle = 1'b0;
      1: q_empty[c] = 1'b0;
      default: inflight[c] = 1'b1;
    endcase
    wait_cycles($urandom_range(3, 1));
    #1;
    ports_idle = 1'b1;
    q_empty = '1;
    inflight = '0;
  endtask

  task automatic test_sr_idle_restart();
    int unsigned sr_idle;
    int unsigned gap;
    int unsigned idle_cycles;
    bit          entered;
    for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
    sr_idle = $urandom_range(200, 40);
    #1;
    q_empty = '1;
    inflight = '0;
    ports_idle = 1'b1;
    cfg.sr_idle = 24'(sr_idle);
    entered = 1'b0;
    for (int unsigned i = 0; i < 30; i++) begin
      gap = $urandom_range(sr_idle - 1, sr_idle / 2);
      if (i == 0) gap = sr_idle - 1;
      repeat (gap) begin
        @(posedge cclk);
        #1;
        if (admit_stop || sr_state || switch_busy) entered = 1'b1;
      end
      activity_pulse();
    end
    check(!entered, $sformatf(
          "self-refresh entry with activity every %0d cycles or less", sr_idle - 1));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check(issued[c].size() == 0, $sformatf(
            "ch%0d: %0d commands while activity came back within SR_IDLE", c, issued[c].size()));
    end

    // With the activity gone, the entry follows after SR_IDLE idle cycles
    idle_cycles = 0;
    while (!admit_stop && idle_cycles < sr_idle + StepTimeout) begin
      @(posedge cclk);
      #1;
      idle_cycles++;
    end
    check(admit_stop, "no self-refresh entry with the channels and ports idle");
    check(idle_cycles >= sr_idle, $sformatf(
          "self-refresh entry after %0d idle cycles, SR_IDLE %0d", idle_cycles, sr_idle));
    `WAIT_FOR("self-refresh", sr_state === 1'b1)
    #(200_000);
    ports_idle = 1'b0;
    `WAIT_FOR("self-refresh exit", sr_state === 1'b0)
    `WAIT_FOR("admission", admit_stop === 1'b0)
    #1;
    cfg.sr_idle = 24'd0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      expect_cmd(c, CMD_PREAB, $sformatf("idle self-refresh ch%0d", c));
      expect_cmd(c, CMD_SRE, $sformatf("idle self-refresh ch%0d", c));
      expect_cmd(c, CMD_SRX, $sformatf("idle self-refresh ch%0d", c));
      check(issued[c].size() == 0, $sformatf("idle self-refresh ch%0d: extra commands", c));
    end
    check_switch_handshakes("switch after idle self-refresh");
  endtask


  // SWITCH BOUND
  // Tables are set so that a switch spans exactly 14 or 15 refresh
  // intervals, one cycle of tXSR apart. Past the bound the switch is refused
  // at its table copy, with no command, handshake or change of set point,
  // and a later switch that runs clears the status. An error step-down past
  // the bound is refused the same way.
  localparam int unsigned BoundRefi = 8;

  // Sets the tables of the target so that the switch from the active table
  // spans 14 intervals, or 15 with one more cycle of tXSR. The target has no
  // MRW entry after the clock change, and its own first waits are at their
  // floor for a later switch away from it.
  function automatic void bound_tables(input int unsigned target, input bit one_past);
    int unsigned count_before;
    int unsigned count_after;
    for (int unsigned n = 0; n < MRW_ENTRIES; n++) sp_mrw[target][n].after = 1'b0;
    sp_timing[target].t_rp        = 8'(RuleWaitMin);
    sp_timing[target].t_ras       = 8'(RuleWaitMin);
    sp_timing[target].t_rtp       = 8'(RuleWaitMin);
    sp_timing[target].t_wr        = 8'(RuleWaitMin);
    sp_timing[target].t_rfcpb     = 8'(RuleWaitMin);
    sp_timing[target].t_rfcab     = 8'(RuleWaitMin);
    sp_timing[target].t_pbr2pbr   = 8'(RuleWaitMin);
    sp_timing[target].t_xp        = 8'(RuleWaitMin);
    sp_timing[target].t_refipb    = 12'(BoundRefi);
    // tXSR 1 spans one interval after the clock change
    sp_timing[target].t_xsr = 8'd1;
    count_before = rule_intervals_sum(timing, sp_timing[target], sp_mrw[target], 1'b0) - 1;
    count_after = 14 - count_before;
    sp_timing[target].t_xsr = 8'(BoundRefi * count_after - 3 + (one_past ? 1 : 0));
  endfunction

  task automatic expect_refused(input string what, input int unsigned from_sp);
    int unsigned refusals;
    int unsigned dones;
    int unsigned changes;
    int unsigned phy_requests;
    refusals = switch_refused_count;
    dones = switch_done_count;
    changes = clk_changes;
    phy_requests = phy_log.size();
    `WAIT_FOR("switch refusal", switch_refused_count != refusals)
    wait_cycles(40);
    check(switch_refused_count == refusals + 1, $sformatf(
          "%s: %0d refusal events", what, switch_refused_count - refusals));
    check(switch_refused, $sformatf("%s: SWITCH_REFUSED status not set", what));
    check(switch_done_count == dones, $sformatf("%s: SWITCH_DONE raised", what));
    check(cur_sp == from_sp && clk_changes == changes && phy_log.size() == phy_requests,
          $sformatf("%s: set point, clock or PHY changed", what));
    check(!switch_busy && !table_req && !admit_stop && !hold, $sformatf(
          "%s: switch still busy or admission stopped", what));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check(issued[c].size() == 0, $sformatf("%s: ch%0d issued %0d commands", what, c,
                                              issued[c].size()));
    end
  endtask

  task automatic test_refuse();
    int unsigned target;
    string       what;
    if (cur_sp != SP0) run_switch(0, $urandom_range(1), 1'b0);

    // One cycle past the bound, by software
    target = 1;
    bound_tables(target, 1'b1);
    check(rule_intervals_sum(timing, sp_timing[target], sp_mrw[target], 1'b0) == 15,
          "tables one past the bound");
    for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
    what = $sformatf("SP0->SP%0d one past the bound", target);
    send_cmd(SW_SWITCH, target);
    expect_refused(what, 0);
    $display("%0t: %s refused, tXSR %0d", $time, what, sp_timing[target].t_xsr);

    // At the bound it runs, and the status clears
    bound_tables(target, 1'b0);
    check(rule_intervals_sum(timing, sp_timing[target], sp_mrw[target], 1'b0) == 14,
          "tables at the bound");
    run_switch(target, $urandom_range(1), 1'b0);
    $display("%0t: SP0->SP%0d at the bound ran, tXSR %0d", $time, target,
             sp_timing[target].t_xsr);

    // Error step-down one past the bound. SP2 has no MRW entry, so its tXSR
    // sets the count.
    target = 2;
    for (int unsigned n = 0; n < MRW_ENTRIES; n++) sp_mrw[target][n].valid = 1'b0;
    bound_tables(target, 1'b1);
    check(rule_intervals_sum(timing, sp_timing[target], sp_mrw[target], 1'b0) == 15,
          "step-down tables one past the bound");
    for (int c = 0; c < NUM_CHANNELS; c++) issued[c].delete();
    #1;
    cfg.auto_step_down = 1'b1;
    @(posedge cclk);
    #1;
    step_down = 2'b01;
    @(posedge cclk);
    #1;
    step_down = '0;
    what = "step-down SP1->SP2 one past the bound";
    expect_refused(what, 1);
    wait_cycles(200);
    check(cur_sp == SP1 && !switch_busy, "refused step-down started again");
    #1;
    cfg.auto_step_down = 1'b0;

    // A command to the active set point copies no table and keeps the status
    send_cmd(SW_SWITCH, 1);
    wait_cycles(20);
    check(switch_refused, "switch to the active set point cleared SWITCH_REFUSED");
  endtask

  // SELF-REFRESH ENTRY AT THE BOUND
  // The boot table gives a self-refresh entry W + tRP + 3 and tXSR + 3 of
  // exactly seven tREFIpb each, 14 intervals in all, or 15 with tRFCab one
  // cycle longer. The registers refuse a table past the bound, so the entry
  // one past it must stop on a_self_refresh_within_bound of the sequencer.
  localparam int unsigned EntryRefi = 11;

  function automatic void entry_bound_table(input int unsigned sp, input bit one_past);
    sp_timing[sp].t_rp       = 8'(RuleWaitMin);
    sp_timing[sp].t_ras      = 8'(RuleWaitMin);
    sp_timing[sp].t_rtp      = 8'(RuleWaitMin);
    sp_timing[sp].t_wr       = 8'(RuleWaitMin);
    sp_timing[sp].t_rfcpb    = 8'(RuleWaitMin);
    sp_timing[sp].t_pbr2pbr  = 8'(RuleWaitMin);
    sp_timing[sp].t_xp       = 8'(RuleWaitMin);
    sp_timing[sp].t_rfcab    = 8'(7 * EntryRefi - 3 - RuleWaitMin + (one_past ? 1 : 0));
    sp_timing[sp].t_xsr      = 8'(7 * EntryRefi - 3);
    sp_timing[sp].t_refipb   = 12'(EntryRefi);
  endfunction

  task automatic test_sr_bound(input bit one_past);
    int unsigned boot_sp;
    int unsigned levels;
    boot_sp = $urandom_range(2);
    entry_bound_table(boot_sp, one_past);
    run_init(boot_sp);
    check(rule_intervals_sum(timing, timing, sp_mrw[boot_sp], 1'b1) == 14 + int'(one_past),
          $sformatf("self-refresh entry of SP%0d spans %0d intervals", boot_sp,
                    rule_intervals_sum(timing, timing, sp_mrw[boot_sp], 1'b1)));
    levels = level_checks;
    test_self_refresh_command();
    check(level_checks > levels, "settle level of the self-refresh entry not checked");
    $display("%0t: self-refresh entry of SP%0d at %0d intervals ran", $time, boot_sp,
             14 + int'(one_past));
  endtask

  // TEST PROCESSES
  // Each test runs in a process of its own. Verilator inlines every task
  // into the process that calls it, so one process holding all the tests
  // became one C++ function of about 190,000 lines, whose compile alone
  // outlasted the build limit on a loaded machine.
  // The process whose name matches marks the test found before its first
  // wait, so the main process needs no list of names.
  string test;
  bit    test_go;
  bit    test_found;
  bit    test_done;

`define FY_FSW_TEST(NAME, BODY) \
  initial begin \
    wait (test_go); \
    if (test == NAME) begin \
      test_found = 1'b1; \
      BODY \
      test_done = 1'b1; \
    end \
  end

  `FY_FSW_TEST("main", test_main();)
  `FY_FSW_TEST("step_order", run_init($urandom_range(2)); test_step_order();)
  `FY_FSW_TEST("step_same_target", run_init($urandom_range(2)); test_step_same_target();)
  `FY_FSW_TEST("step_fixed_target", run_init($urandom_range(2)); test_step_fixed_target();)
  `FY_FSW_TEST("sr_command_switch", run_init($urandom_range(2)); test_sr_command_switch();)
  `FY_FSW_TEST("sr_stop_wake", run_init($urandom_range(2)); test_sr_stop_wake();)
  `FY_FSW_TEST("sr_idle_restart", run_init($urandom_range(2)); test_sr_idle_restart();)
  `FY_FSW_TEST("step_floor_events", run_init($urandom_range(2)); test_step_floor_events();)
  `FY_FSW_TEST("sr_port_reset", run_init($urandom_range(2)); test_sr_port_reset();)
  `FY_FSW_TEST("pd_refresh", run_init($urandom_range(2)); test_pd_refresh();)
  `FY_FSW_TEST("sr_status_hold", run_init($urandom_range(2)); test_sr_status_hold();)
  `FY_FSW_TEST("sr_entry_window", run_init($urandom_range(2)); test_sr_entry_window();)
  `FY_FSW_TEST("pd_race", run_init($urandom_range(2)); test_pd_race();)
  `FY_FSW_TEST("pd_reentry", run_init($urandom_range(2)); test_pd_reentry();)
  `FY_FSW_TEST("refuse", run_init($urandom_range(2)); test_refuse();)
  `FY_FSW_TEST("sr_bound", test_sr_bound(1'b0);)
  `FY_FSW_TEST("sr_past_bound", test_sr_bound(1'b1);)

`undef FY_FSW_TEST

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "main";
    void'($urandom(seed));
    $display("tb_fy_fsw: test %s seed %0d", test, seed);
    tables_randomize();
    #1;
    cresetn = 1'b0;
    #20_000;
    cresetn = 1'b1;
    wait (rst_n);

    test_go = 1'b1;
    #1;
    if (test_found) wait (test_done);
    else check(1'b0, $sformatf("unknown test %s", test));
    if (test inside {"pd_refresh", "pd_race", "pd_reentry"}) begin
      check_switch_handshakes("switch after power-down");
    end
    if (test == "main") begin
      check(level_checks > 0 && hold_mrws > 0, $sformatf(
            "%0d settle levels and %0d MRW in a hold checked", level_checks, hold_mrws));
    end
    $display("tb_fy_fsw: %0d settle levels checked, %0d MRW of a switch in the refresh hold",
             level_checks, hold_mrws);

    $display("tb_fy_fsw: %0d switches, overhead max %0d mean %0d cycles (limit %0d)", switch_count,
             overhead_max, (switch_count == 0) ? 0 : overhead_sum / switch_count, OverheadLimit);
    $display("tb_fy_fsw: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  task automatic test_main();
    int unsigned target;
    int unsigned refused;

    // Commands before initialization are refused
    refused = refused_count;
    send_cmd(SW_SWITCH, 1);
    wait_cycles(2);
    check(refused_count == refused + 1, "command before initialization not refused");

    run_init($urandom_range(2));

    // Random switches in both modes
    for (int unsigned i = 0; i < Switches; i++) begin
      do target = $urandom_range(2); while (target == cur_sp);
      run_switch(target, $urandom_range(1), 1'b0);
    end

    // Step-down from the error policy
    #1;
    cfg.auto_step_down = 1'b1;
    if (cur_sp == SP2) run_switch(0, 1'b0, 1'b0);
    run_switch(cur_sp + 1, 1'b0, 1'b1);

    // Step-down takes precedence over a pending switch to a higher rate. The
    // step-down comes once SP1 is active, because one requested at SP0 is
    // dropped when the switch reaches SP1. The slow PHY release keeps the
    // switch busy after that.
    if (cur_sp != SP0) run_switch(0, 1'b1, 1'b0);
    begin
      int unsigned dones;
      dones = switch_done_count;
      table_delay_extra = 40;
      phy_delay_min = 30;
      phy_delay_max = 40;
      send_cmd(SW_SWITCH, 1);
      `WAIT_FOR("busy", switch_busy === 1'b1)
      send_cmd(SW_SWITCH, 0);
      `WAIT_FOR("first set point", (cur_sp == SP1) && switch_busy)
      #1;
      step_down = 2'b01;
      @(posedge cclk);
      #1;
      step_down = '0;
      table_delay_extra = 0;
      phy_delay_min = 1;
      phy_delay_max = 8;
      `WAIT_FOR("first switch end", switch_busy === 1'b0)
      `WAIT_FOR("second switch", switch_busy === 1'b1)
      `WAIT_FOR("second table request", table_req === 1'b1)
      check(table_sp == SP2, "step-down did not go ahead of the software switch");
      `WAIT_FOR("second switch end", switch_busy === 1'b0)
      `WAIT_FOR("third switch", switch_busy === 1'b1)
      `WAIT_FOR("third table request", table_req === 1'b1)
      check(table_sp == SP0, "pending software switch lost after the step-down");
      `WAIT_FOR("third switch end", switch_busy === 1'b0)
      wait_cycles(4);
      check(switch_done_count == dones + 3, "switch count with a step-down in between");
      check(cur_sp == SP0, "set point after the three switches");
    end
    #1;
    cfg.auto_step_down = 1'b0;

    // Refused commands: SP3 and a second pending command
    refused = refused_count;
    send_cmd(SW_SWITCH, 3);
    wait_cycles(2);
    check(refused_count == refused + 1, "switch to SP3 not refused");

    refused = refused_count;
    send_cmd(SW_SR_EXIT, 0);
    wait_cycles(2);
    check(refused_count == refused + 1, "self-refresh exit outside self-refresh not refused");

    // A withdrawal before the table copy drops the switch
    table_delay_extra = 60;
    send_cmd(SW_SWITCH, (cur_sp == SP0) ? 1 : 0);
    `WAIT_FOR("table request", table_req === 1'b1)
    wait_cycles(3);
    send_cmd(SW_NONE, 0);
    wait_cycles(3);
    check(!table_req && !switch_busy && !admit_stop, "withdrawn switch still running");
    table_delay_extra = 0;
    wait_cycles(100);
    check(!switch_busy, "withdrawn switch restarted");

    // Real-time port watermark wait, met and timed out
    #1;
    rt_present = 1'b1;
    cfg.rt_watermark = 8'd100;
    cfg.rt_timeout = 16'd50;
    rt_level = 8'd120;
    run_switch((cur_sp == SP0) ? 1 : 0, 1'b0, 1'b0);
    check(!wm_timeout, "watermark met but timeout reported");
    #1;
    rt_level = 8'd10;
    run_switch((cur_sp == SP0) ? 1 : 0, 1'b1, 1'b0);
    check(wm_timeout, "watermark wait timeout not reported");
    #1;
    rt_idle = 1'b1;
    run_switch((cur_sp == SP0) ? 1 : 0, 1'b0, 1'b0);
    check(!wm_timeout, "idle real-time port did not end the wait");
    #1;
    rt_present = 1'b0;
    rt_idle = 1'b0;

    $display("%0t: test_power_down", $time);
    test_power_down();
    $display("%0t: test_self_refresh_command", $time);
    test_self_refresh_command();
    $display("%0t: test_self_refresh_idle", $time);
    test_self_refresh_idle();

    // Controller reset in mid-switch, then initialization again. The PHY is
    // slow to drop its acknowledge, so initialization must wait for it.
    phy_delay_max = 200;
    phy_delay_min = 150;
    send_cmd(SW_SWITCH, (cur_sp == SP0) ? 2 : 0);
    `WAIT_FOR("clock request", clk_req === 1'b1)
    wait_cycles(2);
    #1;
    cresetn = 1'b0;
    cfg.init_en = 1'b0;
    traffic = 1'b0;
    #20_000;
    cresetn = 1'b1;
    wait (rst_n);
    tables_randomize();
    run_init($urandom_range(2));
    phy_delay_max = 8;
    phy_delay_min = 1;
    for (int unsigned i = 0; i < 6; i++) begin
      do target = $urandom_range(2); while (target == cur_sp);
      run_switch(target, $urandom_range(1), 1'b0);
    end
  endtask

  // WATCHDOG
  initial begin
    #(64'd2_000_000_000);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
