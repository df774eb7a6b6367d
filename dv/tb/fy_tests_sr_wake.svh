// SELF-REFRESH EXIT AROUND THE CLOCK STOP REQUEST
// With every port idle and pclk at 3 ns, self-refresh is entered by command.
// Once the block has issued PREAB and SRE and raised clk_req_o with
// clk_stop_o, software writes a self-refresh exit or a switch 0 to 28 ns
// after that rise. The clock generator acknowledges 20 to 200 ns after the
// request and holds cclk 1 to 30 ns later if wake_o is low then. The write
// must be accepted, and the block must issue SRX within the exit bound and
// then serve the command. In the reset variant the clock runs in
// self-refresh only for a pending port reset, and the exit is written after
// the block asks again for the clock stop.
//
// The specification gives no latency of its own for a self-refresh exit. The
// exit is the tail of steps 7 and 8 of a switch, whose overhead beyond its
// programmed waits and handshake latencies is at most 96 cycles, so SRX must
// follow within tSR plus 96 cycles at the active set point, plus the ack
// fall and restart delays of the clock generator. It is counted from the
// later of the accepted write and the rise of clk_ack_i, and it is checked
// before anything else waits on the block, so a held cclk fails the round
// at that bound.
class fy_test_sr_wake extends fy_test_spec;
  typedef enum {
    WakeExit,
    WakeSwitch,
    WakeReset
  } wake_kind_e;

  localparam realtime PclkHalf = 1500ps;
  localparam realtime AckFall = 5ns;  // clock generator, clk_req_o low to clk_ack_i low
  localparam int unsigned OverheadCycles = 96;
  localparam int unsigned MaxOffsetNs = 26;  // accepted at most about 28 ns after the rise
  localparam realtime ApbLead = 6ns;  // call to the accepting pclk edge, middle of its range
  localparam realtime AckLimit = 201ns;  // latest drawn acknowledge, 200 ns after the request
  localparam realtime PollStep = 10ns;
  localparam realtime HangWait = 40us;  // after a missed bound, tells a late SRX from none
  localparam time EntryLimit = 50us;  // CMD entry to the stop request, ports idle
  localparam time HoldLimit = 10us;  // stop request to cclk held in a reset round
  localparam time RestartLimit = 5us;  // port reset to cclk running
  localparam time RestopLimit = 20us;  // cclk running to the second stop request
  localparam time StatusLimit = 2us;  // SRX to STATUS.SELF_REFRESH clear over APB
  // A switch after its SRX takes its programmed waits, the PHY and clock
  // handshakes and at most 96 further cycles. With the reset tables these sum
  // to about 3.5 us at SP2, the slowest set point.
  localparam time SwitchLimit = 10us;

  wake_kind_e kind;
  string name;
  int rounds;
  int unsigned in_window;  // rounds whose write landed before the stop point
  int unsigned held;  // rounds in which cclk was held after the acknowledge
  realtime offset_min;
  realtime offset_max;
  real bound_share_max;  // largest share of the exit bound taken by an SRX

  // LAST STOP HANDSHAKE
  realtime req_at;
  realtime ack_at;
  realtime held_at;
  bit stopped;
  logic wake_at_stop;
  logic req_at_stop;
  int unsigned requests;

  function new(fy_tb_env env, wake_kind_e kind, string name);
    super.new(env);
    this.kind = kind;
    this.name = name;
    rounds = 6;
    min_checked = 8;
    in_window = 0;
    held = 0;
    requests = 0;
    offset_min = 1s;
    offset_max = 0;
    bound_share_max = 0.0;
  endfunction

  function realtime period(int sp);
    return env.dev_cfg.period_ns[sp] * 1ns;
  endfunction

  // Next stop request and its acknowledge, with the hold that may follow.
  // The waits are on events, because a fine polling step slows the whole
  // simulation, and a request that never comes ends the run at the limit.
  task wait_stop_request(time limit, string what, output bit ok);
    int unsigned serial;
    serial = requests;
    fork
      begin
        #(limit);
        if (requests == serial) begin
          fy_tb_log::error(name, $sformatf("no clock stop request %0t after %s", limit, what));
          env.finish();
        end
      end
    join_none
    wait (env.clk_vif.req === 1'b1 && env.clk_vif.ack === 1'b0);
    requests++;
    req_at = $realtime;
    ok = env.clk_vif.stop === 1'b1;
    if (!ok) begin
      fy_tb_log::error(name, {"clk_req_o rose with clk_stop_o low after ", what});
      return;
    end
    stopped = 0;
    ack_at = 0;
    held_at = 0;
    fork
      begin
        wait (env.clk_vif.ack === 1'b1);
        ack_at = $realtime;
        #(env.clk_vif.stop_delay_ns * 1ns + 1ps);
        wake_at_stop = env.clk_vif.wake;
        req_at_stop = env.clk_vif.req;
        wait (env.clk_vif.ack !== 1'b1 || env.clk_vif.running !== 1'b1);
        stopped = env.clk_vif.running !== 1'b1;
        if (stopped) held_at = $realtime;
      end
    join_none
  endtask

  // CMD write whose access phase lands near offset after the request. The
  // master returns at the falling pclk edge after the accepting rising one.
  task timed_cmd(realtime offset, logic [31:0] value, output realtime accepted);
    realtime start;
    bit slverr;
    start = req_at + offset - ApbLead;
    if (start > $realtime) #(start - $realtime);
    env.apb.write(REG_CMD, value, slverr);
    accepted = $realtime - PclkHalf;
    if (slverr) fy_tb_log::error(name, $sformatf("CMD %08h written in self-refresh: PSLVERR", value));
  endtask

  // Clock generator settings of the next stop request, from the test's seed.
  task draw_clock(output int unsigned ack_ns, output int unsigned stop_ns,
                  output int unsigned restart_ns);
    ack_ns = fy_urand_range(20, 200);
    stop_ns = fy_urand_range(1, 30);
    restart_ns = ($urandom % 2 == 0) ? 0 : fy_urand_range(1, 200);
    env.clk_vif.stop_ack_min_ns = ack_ns;
    env.clk_vif.stop_ack_max_ns = ack_ns;
    env.clk_vif.stop_delay_min_ns = stop_ns;
    env.clk_vif.stop_delay_max_ns = stop_ns;
    env.clk_restart_ns = int'(restart_ns);
  endtask

  // The first stop of a reset round, which must hold cclk.
  task default_clock();
    env.clk_vif.stop_ack_min_ns = 20;
    env.clk_vif.stop_ack_max_ns = 200;
    env.clk_vif.stop_delay_min_ns = 1;
    env.clk_vif.stop_delay_max_ns = 30;
    env.clk_restart_ns = 0;
  endtask

  function bit srx_done(int unsigned srx_before[NUM_CHANNELS]);
    foreach (srx_before[ch]) if (env.device[ch].n_srx == srx_before[ch]) return 0;
    return 1;
  endfunction

  // SRX on both channels by the deadline, with the edge time of the later
  // one as the device model recorded it.
  task wait_srx(int unsigned srx_before[NUM_CHANNELS], realtime deadline, output bit seen,
                output realtime srx_at);
    realtime step;
    bit last;
    seen = 0;
    srx_at = 0;
    last = 0;
    forever begin
      if (srx_done(srx_before)) begin
        seen = 1;
        foreach (srx_before[ch]) begin
          if (env.device[ch].srx_time > srx_at) srx_at = env.device[ch].srx_time;
        end
        return;
      end
      if (last) return;

      // The last step ends the loop even when it rounds to no delay at all.
      step = deadline - $realtime;
      last = step <= PollStep;
      if (step > 0) #(last ? step : PollStep);
    end
  endtask

  function string clock_text();
    if (env.clk_vif.running === 1'b1) return "cclk running";
    if (stopped) return $sformatf("cclk held since %0t", held_at);
    return "cclk held";
  endfunction

  // Entry by command, up to the stop request, with its checks.
  task enter(int round, output bit ok);
    int unsigned sre_before[NUM_CHANNELS];
    int unsigned preab_before[NUM_CHANNELS];
    env.wait_all_idle();
    #1us;
    foreach (sre_before[ch]) begin
      sre_before[ch] = env.device[ch].n_sre;
      preab_before[ch] = env.device[ch].n_preab;
    end
    clear_int(INT_CMD_REFUSED | INT_SWITCH_DONE);
    env.reg_write(REG_CMD, CMD_SR_ENTER);
    wait_stop_request(EntryLimit, $sformatf("the entry of round %0d", round), ok);
    if (!ok) return;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (env.device[ch].n_preab == preab_before[ch] || env.device[ch].n_sre != sre_before[ch] + 1
          || !env.device[ch].self_refresh) begin
        fy_tb_log::error(name, $sformatf(
                         "round %0d channel %0d: %0d PREAB and %0d SRE before the clock stop request",
                         round, ch, env.device[ch].n_preab - preab_before[ch],
                         env.device[ch].n_sre - sre_before[ch]));
        ok = 0;
      end
    end
  endtask

  // Port reset while cclk is held, then the second stop request.
  task reset_wake(int round, int port, output int unsigned ack_ns, output int unsigned stop_ns,
                  output int unsigned restart_ns, output bit ok);
    time started;
    ack_ns = 0;
    stop_ns = 0;
    restart_ns = 0;
    started = $time;
    while (env.clk_vif.running !== 1'b0 && $time - started < HoldLimit) #10ns;
    if (env.clk_vif.running !== 1'b0) begin
      fy_tb_log::error(name, $sformatf("round %0d: cclk not held %0t after the stop request",
                                       round, HoldLimit));
      ok = 0;
      return;
    end
    draw_clock(ack_ns, stop_ns, restart_ns);
    #(fy_urand_range(50, 500) * 1ns);
    env.axi_vif[port].aresetn = 1'b0;
    started = $time;
    while (env.clk_vif.running !== 1'b1 && $time - started < RestartLimit) #5ns;
    if (env.clk_vif.running !== 1'b1) begin
      fy_tb_log::error(name, $sformatf("round %0d: cclk not restarted for the reset of port %0d",
                                       round, port));
      ok = 0;
      return;
    end
    wait_stop_request(RestopLimit, $sformatf("the reset of port %0d in round %0d", port, round),
                      ok);
  endtask

  // The AXI waits here and in enter are bounded by the watchdog of the
  // bench, which ends the run after 20,000 aclk cycles without a response.
  task traffic(int round);
    fy_axi_txn txn;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    for (int port = 0; port < env.num_ports; port++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        addr = block_addr(ch, 4 * port + ch, 80 + round);
        data = fy_random_data();
        env.write_block(env.writer(port), addr, data, 6'(port));
        env.read_block(port, addr, txn, 6'h30);
        if (txn.rresp[0] != RESP_OKAY || txn.rdata[0] !== data) begin
          fy_tb_log::error(name, $sformatf(
                           "round %0d: read of port %0d at %08h after the exit: RRESP %0d, data %s",
                           round, port, addr, txn.rresp[0],
                           txn.rdata[0] === data ? "as written" : "differs"));
        end
      end
    end
  endtask

  task one_round(int round);
    logic [31:0] status;
    logic [31:0] value;
    int unsigned srx_before[NUM_CHANNELS];
    int unsigned ack_ns;
    int unsigned stop_ns;
    int unsigned restart_ns;
    int unsigned offset_ns;
    int unsigned sr_cycles;
    int sp;
    int target;
    int port;
    realtime accepted;
    realtime offset;
    realtime limit;
    realtime from;
    realtime srx_at;
    realtime delay;
    real share;
    bit ok;
    bit seen;
    string what;

    // Each round starts at a set point of its own
    current_sp(sp);
    if (sp != round % NUM_SP) begin
      switch_to(round % NUM_SP);
      sp = round % NUM_SP;
    end
    target = (sp + 1 + $urandom % 2) % NUM_SP;
    port = round % env.num_ports;
    offset_ns = fy_urand_range(0, MaxOffsetNs);
    if (kind == WakeReset) begin
      default_clock();
      enter(round, ok);
      if (!ok) return;
      reset_wake(round, port, ack_ns, stop_ns, restart_ns, ok);
    end else begin
      draw_clock(ack_ns, stop_ns, restart_ns);
      enter(round, ok);
    end
    if (!ok) return;
    fy_tb_log::info(name, $sformatf("round %0d SP%0d: clock stop request at %0t", round, sp,
                                    req_at));

    // The command near the rise of the stop request
    foreach (srx_before[ch]) srx_before[ch] = env.device[ch].n_srx;
    value = (kind == WakeSwitch) ? cmd_value(target) : CMD_SR_EXIT;
    what = (kind == WakeSwitch) ? $sformatf("switch to SP%0d", target) : "exit";
    timed_cmd(offset_ns * 1ns, value, accepted);
    offset = accepted - req_at;
    if (offset < offset_min) offset_min = offset;
    if (offset > offset_max) offset_max = offset;

    // SRX within the exit bound
    while (ack_at == 0 && !srx_done(srx_before) && $realtime - req_at < AckLimit) #1ns;
    if (ack_at == 0 && !srx_done(srx_before)) begin
      fy_tb_log::error(name, $sformatf("round %0d: no clk_ack_i %0.1f ns after the stop request",
                                       round, AckLimit / 1ns));
    end
    if (ack_at != 0 && accepted < ack_at + stop_ns * 1ns) in_window++;
    from = (accepted > ack_at) ? accepted : ack_at;

    // Copy tSR into an integer first. Added to an integer inside the real
    // expression, the field keeps the timing fields above it in Verilator 5.052.
    sr_cycles = env.dev_cfg.timing[sp].t_sr;
    limit = AckFall + restart_ns * 1ns + (sr_cycles + OverheadCycles) * period(sp);
    wait_srx(srx_before, from + limit, seen, srx_at);
    if (!seen) begin
      fy_tb_log::error(name, $sformatf(
                       "round %0d: no SRX within %0.1f ns of the %s write (offset %0.1f ns, ack %0d ns, stop delay %0d ns, restart %0d ns), %s, wake_o %b",
                       round, limit / 1ns, what, offset / 1ns, ack_ns, stop_ns, restart_ns,
                       clock_text(), env.clk_vif.wake));
      wait_srx(srx_before, $realtime + HangWait, seen, srx_at);
      if (!seen) begin
        fy_tb_log::error(name, $sformatf("round %0d: still no SRX %0t later, %s, wake_o %b", round,
                                         HangWait, clock_text(), env.clk_vif.wake));
        env.finish();
      end
    end
    delay = srx_at - from;
    share = real'(delay) / real'(limit);
    if (share > bound_share_max) bound_share_max = share;
    if (stopped) held++;
    fy_tb_log::info(name, $sformatf(
                    "round %0d SP%0d: %s accepted %0.1f ns after clk_req_o, ack %0d ns, stop delay %0d ns, restart %0d ns, wake_o %b and clk_req_o %b at the stop point, cclk %s, SRX %0.1f of %0.1f ns",
                    round, sp, what, offset / 1ns, ack_ns, stop_ns, restart_ns, wake_at_stop,
                    req_at_stop, stopped ? "held" : "kept running", delay / 1ns, limit / 1ns));
    wait_cmd_free(name);

    // The command served
    if (kind == WakeSwitch) begin
      poll_reg(REG_STATUS, 32'h3 | STATUS_SWITCH_BUSY | STATUS_CMD_PENDING, 32'(target),
               SwitchLimit, status);
      if (int'(status[1:0]) != target || (status & STATUS_SWITCH_BUSY) != 0) begin
        fy_tb_log::error(name, $sformatf(
                         "round %0d: STATUS %08h %0t after the SRX, expected CUR_SP %0d and no switch",
                         round, status, SwitchLimit, target));
      end
      expect_int(name, INT_SWITCH_DONE, 1, $sformatf("round %0d switch", round));
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (env.device[ch].dev_sp != 2'(target) || env.clk_vif.cur_sp !== 2'(target)) begin
          fy_tb_log::error(name, $sformatf(
                           "round %0d channel %0d: device at SP%0d, cclk at SP%0d, after a switch to SP%0d",
                           round, ch, env.device[ch].dev_sp, env.clk_vif.cur_sp, target));
        end
      end
    end else begin
      if (kind == WakeReset) begin
        #(fy_urand_range(100, 1000) * 1ns);
        env.axi_vif[port].aresetn = 1'b1;
      end
      poll_reg(REG_STATUS, STATUS_SELF_REFRESH, 0, StatusLimit, status);
      if ((status & STATUS_SELF_REFRESH) != 0) begin
        fy_tb_log::error(name, $sformatf(
                         "round %0d: STATUS %08h with SELF_REFRESH %0t after the SRX", round,
                         status, StatusLimit));
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (env.device[ch].self_refresh) begin
        fy_tb_log::error(name, $sformatf("round %0d channel %0d: in self-refresh after the SRX",
                                         round, ch));
      end
    end
    expect_int(name, INT_CMD_REFUSED, 0, $sformatf("round %0d %s", round, what));
    traffic(round);
  endtask

  virtual task body();
    env.apb_vif.pclk_half = PclkHalf;
    env.bringup();
    start_monitor();
    for (int round = 0; round < rounds; round++) one_round(round);
    figure(name, $sformatf(
           "%0d rounds, command accepted %0.1f to %0.1f ns after clk_req_o, %0d before the stop point, cclk held after the acknowledge in %0d, SRX at up to %0.2f of the exit bound",
           rounds, offset_min / 1ns, offset_max / 1ns, in_window, held, bound_share_max));
    if (in_window == 0) fy_tb_log::error(name, "no command landed before the stop point");
  endtask
endclass

// SELF-REFRESH WAKE TEST SELECTION
function automatic fy_test fy_make_sr_wake_test(string name, fy_tb_env env);
  fy_test_sr_wake test;
  case (name)
    "sr-wake-exit": test = new(env, fy_test_sr_wake::WakeExit, name);
    "sr-wake-switch": test = new(env, fy_test_sr_wake::WakeSwitch, name);
    "sr-wake-reset": test = new(env, fy_test_sr_wake::WakeReset, name);
    default: return fy_make_reserve_test(name, env);
  endcase
  return test;
endfunction
