// SAME-BLOCK WRITES FROM EVERY PORT
// Every port reads and writes sixteen blocks with random strobes, so writes
// of different ports often overlap in time on one block. The reference model
// then has to explain each read beat by whole write requests.
class fy_test_overlap extends fy_test;
  int unsigned per_port = 300;
  logic [AXI_ADDR_W-1:0] base = 32'h0061_0000;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 200;
    void'($value$plusargs("txns=%d", per_port));
  endfunction

  virtual task body();
    int unsigned submitted[MAX_PORTS];
    bit more;
    env.bringup();
    env.fill(base, 512);
    foreach (submitted[p]) submitted[p] = 0;
    do begin
      more = 0;
      for (int port = 0; port < env.num_ports; port++) begin
        while (submitted[port] < per_port && env.master[port].pending() < 16) begin
          fy_axi_txn txn;
          txn = fy_axi_txn::random_burst(port, ($urandom % 2 == 0) && !env.read_only[port], base,
                                         512, 4, 1);
          env.master[port].submit(txn);
          submitted[port]++;
        end
        if (submitted[port] < per_port) more = 1;
      end
      #50ns;
    end while (more);
    env.wait_all_idle();

    $display(
        "FIGURE overlap: %0d read beats met two writes unordered against each other, %0d of %0d explained beats needed two or more writes",
        env.model.order_free, env.model.order_mixed, env.model.order_checks);
    if (env.model.order_free == 0) begin
      fy_tb_log::error("overlap", "no read met two writes that overlap in time");
    end
  endtask
endclass

// RESETS AT PHASES OF CCLK
// Each reset is asserted a chosen number of ps after a rising cclk edge, the
// offsets spread evenly over one period, while every port streams reads and
// writes to one shared pool.
class fy_test_reset_phase extends fy_test_reset;
  int phases = 16;
  longint unsigned beats[MAX_PORTS];  // R and W handshakes per port
  bit counting;

  function new(fy_tb_env env);
    super.new(env);
    void'($value$plusargs("phases=%d", phases));
  endfunction

  function int unsigned cclk_period_ps();
    case (env.clk_vif.cur_sp)
      2'd0: return 3125;
      2'd1: return 6250;
      default: return 12500;
    endcase
  endfunction

  function int unsigned phase_offset(int k);
    return (cclk_period_ps() * k) / phases;
  endfunction

  task at_cclk_phase(int unsigned offset_ps);
    @(posedge env.clk_vif.cclk);
    #(offset_ps * 1ps);
  endtask

  task count_beats();
    if (counting) return;
    counting = 1;
    foreach (beats[p]) beats[p] = 0;
    for (int port = 0; port < env.num_ports; port++) begin
      automatic int p = port;
      fork
        forever begin
          @(negedge env.axi_vif[p].aclk);
          if (env.axi_vif[p].r_fire === 1'b1 || env.axi_vif[p].w_fire === 1'b1) beats[p]++;
        end
      join_none
    end
  endtask

  // Port resets port, then offers a write and a read from the first cycle
  // it may accept, and checks the first read returns a block written before.
  task port_round(int round, int port, int unsigned offset_ps, ref longint unsigned fewest_beats);
    fy_axi_txn write_txn;
    fy_axi_txn read_txn;
    fy_axi_txn check_txn;
    logic [AXI_ADDR_W-1:0] known;
    logic [AXI_DATA_W-1:0] known_data;
    longint unsigned at_reset[MAX_PORTS];
    int unsigned in_flight;

    known = block_addr(round % 2, round, 30);
    known_data = fy_random_data();
    env.write_block(env.writer((port + 1) % env.num_ports), known, known_data, 6'h30);
    random_delay(300, 1000);
    wait_in_flight(port);
    in_flight = env.master[port].in_flight.size();

    at_cclk_phase(offset_ps);
    foreach (at_reset[p]) at_reset[p] = beats[p];
    env.axi_vif[port].aresetn = 1'b0;
    random_delay(200, 600);

    // Every other port with work must have moved during the reset
    for (int other = 0; other < env.num_ports; other++) begin
      if (other == port || env.master[other].idle()) continue;
      if (beats[other] - at_reset[other] < fewest_beats)
        fewest_beats = beats[other] - at_reset[other];
      if (beats[other] == at_reset[other]) begin
        fy_tb_log::error("reset-phase", $sformatf(
                         "port %0d made no R or W beat while port %0d was in reset", other, port));
      end
    end
    env.axi_vif[port].aresetn = 1'b1;

    first_access(port, block_addr((round + 1) % 2, round, 31), known, write_txn, read_txn);
    env.master[port].wait_done(read_txn);
    if (write_txn != null) env.master[port].wait_done(write_txn);
    if (read_txn.rresp[0] != RESP_OKAY || read_txn.rdata[0] !== known_data) begin
      fy_tb_log::error("reset-phase", $sformatf(
                       "first read after the reset of port %0d at +%0d ps: resp %0d, data %s",
                       port,
                       offset_ps,
                       read_txn.rresp[0],
                       read_txn.rdata[0] === known_data ? "as written" : "differs"
                       ));
    end
    if (write_txn != null && write_txn.bresp != RESP_OKAY) begin
      fy_tb_log::error("reset-phase", $sformatf(
                       "first write after the reset of port %0d at +%0d ps: BRESP %0d",
                       port,
                       offset_ps,
                       write_txn.bresp
                       ));
    end
    if (write_txn != null) begin
      env.read_block((port + 2) % env.num_ports, write_txn.addr, check_txn, 6'h23);
    end
    fy_tb_log::info("reset-phase", $sformatf(
                    "port %0d reset at +%0d ps with %0d in flight, first access done",
                    port,
                    offset_ps,
                    in_flight
                    ));
  endtask
endclass

class fy_test_reset_port_phase extends fy_test_reset_phase;
  function new(fy_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    longint unsigned fewest_beats;
    fewest_beats = '1;
    setup();
    count_beats();
    background();
    for (int round = 0; round < phases; round++) begin
      port_round(round, round % env.num_ports, phase_offset(round), fewest_beats);
    end
    end_background();
    $display(
        "FIGURE reset-port-phase: %0d port resets at offsets 0 to %0d ps of a %0d ps cclk period, fewest R and W beats of another port during one reset %0d",
        phases, phase_offset(phases - 1), cclk_period_ps(), fewest_beats);
  endtask
endclass

// A controller reset must end every transaction the ports had accepted with
// SLVERR. The scoreboard allows OKAY only for an answer the port showed at or
// before the second aclk edge after cresetn_i fell, and compares its data
// with the image from before the reset.
class fy_test_reset_ctrl_phase extends fy_test_reset_phase;
  int unsigned slverr_seen;
  int unsigned okay_seen;
  int unsigned forgotten;

  function new(fy_tb_env env);
    super.new(env);
  endfunction

  // Transactions the scoreboard holds as accepted and not yet answered.
  function void accepted(ref fy_axi_txn hit[$]);
    hit.delete();
    for (int port = 0; port < env.num_ports; port++) begin
      foreach (env.sb.writes[port][k]) hit.push_back(env.sb.writes[port][k]);
      foreach (env.sb.reads[port][id])
      foreach (env.sb.reads[port][id][k]) begin
        hit.push_back(env.sb.reads[port][id][k]);
      end
    end
  endfunction

  task check_answers(fy_axi_txn hit[$], time t_reset);
    foreach (hit[k]) begin
      while (!hit[k].done) @(negedge env.axi_vif[hit[k].port].aclk);
      if (hit[k].aborted) continue;
      if (!hit[k].ctrl_reset_hit) begin
        fy_tb_log::error("reset-ctrl-phase", $sformatf(
                         "transaction outstanding at the reset not marked as hit: %s",
                         hit[k].describe()));
      end
      if (hit[k].write) begin
        if (hit[k].bresp == RESP_SLVERR) slverr_seen++;
        else okay_seen++;
      end else begin
        foreach (hit[k].rresp[b]) begin
          if (hit[k].t_beat[b] <= t_reset) continue;
          if (hit[k].rresp[b] == RESP_SLVERR) slverr_seen++;
          else okay_seen++;
        end
      end
    end
  endtask

  virtual task body();
    fy_axi_txn write_txn[MAX_PORTS];
    fy_axi_txn read_txn[MAX_PORTS];
    fy_axi_txn check_txn;
    fy_axi_txn hit[$];
    logic [AXI_ADDR_W-1:0] known;
    logic [AXI_DATA_W-1:0] known_data;
    time t_reset;
    int unsigned hit_total;
    slverr_seen = 0;
    okay_seen = 0;
    forgotten = 0;
    hit_total = 0;
    setup();
    background();
    for (int round = 0; round < phases; round++) begin
      known = block_addr(round % 2, 50 + round, 30);
      known_data = fy_random_data();
      env.write_block(env.writer(round % env.num_ports), known, known_data, 6'h31);
      random_delay(1000, 3000);

      at_cclk_phase(phase_offset(round));
      accepted(hit);
      hit_total += hit.size();
      if (hit.size() == 0) fy_tb_log::error("reset-ctrl-phase", "nothing accepted to reset");
      t_reset = $time;
      fy_tb_log::info("reset-ctrl-phase", $sformatf(
                      "cresetn low at +%0d ps with %0d accepted", phase_offset(round), hit.size()));
      env.ctrl_reset_assert();
      if (env.model.blocks.size() != 0) begin
        fy_tb_log::error(
            "reset-ctrl-phase", $sformatf(
            "reference model keeps %0d blocks across the controller reset", env.model.blocks.size()
            ));
      end
      random_delay(100, 800);
      env.rst_vif.cresetn = 1'b1;

      for (int port = 0; port < env.num_ports; port++) begin
        first_access(port, block_addr(port % 2, 40 + port, 32 + round), block_addr(
                     port % 2, 40 + port, 32 + round), write_txn[port], read_txn[port]);
      end
      for (int port = 0; port < env.num_ports; port++) begin
        env.master[port].wait_done(read_txn[port]);
        if (write_txn[port] != null) env.master[port].wait_done(write_txn[port]);
        if ((write_txn[port] != null && write_txn[port].bresp != RESP_OKAY) ||
            read_txn[port].rresp[0] != RESP_OKAY) begin
          fy_tb_log::error("reset-ctrl-phase", $sformatf(
                           "first access of port %0d after the reset at +%0d ps: BRESP %0d, RRESP %0d",
                           port,
                           phase_offset(
                               round
                           ),
                           write_txn[port] != null ? write_txn[port].bresp : RESP_OKAY,
                           read_txn[port].rresp[0]
                           ));
        end
        env.read_block(port, block_addr(port % 2, 40 + port, 32 + round), check_txn, 6'h23);
      end
      check_answers(hit, t_reset);

      // The block written before the reset now holds whatever the device
      // was initialized to, which the model must accept.
      env.read_block(round % env.num_ports, known, check_txn, 6'h24);
      if (check_txn.rresp[0] == RESP_OKAY && check_txn.rdata[0] !== known_data) forgotten++;
    end
    end_background();

    $display(
        "FIGURE reset-ctrl-phase: %0d controller resets at offsets 0 to %0d ps of a %0d ps cclk period, %0d transactions accepted at the resets, %0d SLVERR and %0d OKAY answers after them, %0d addresses taken in the first two aclk edges, %0d OKAY and %0d SLVERR answers of reset transactions checked by the scoreboard, %0d OKAY read beats compared with the image before the reset, %0d of %0d blocks written before a reset read back changed",
        phases, phase_offset(phases - 1), cclk_period_ps(), hit_total, slverr_seen, okay_seen,
        env.sb.n_late_accepts, env.sb.n_reset_okay, env.sb.n_reset_slverr,
        env.sb.n_reset_data_checked, forgotten, phases);
    if (slverr_seen == 0) fy_tb_log::error("reset-ctrl-phase", "no SLVERR answer after any reset");
    if (forgotten == 0) begin
      fy_tb_log::error(
          "reset-ctrl-phase",
          "no block written before a reset read back changed, so forgetting was not tested");
    end

    // The pool is written again and read back
    foreach (pages[k]) env.fill(pages[k], 4096);
    random_traffic(pages, 100, 70, 8);
  endtask
endclass

// CONTROLLER RESET INSIDE A PORT RESET
class fy_test_reset_ctrl_in_port extends fy_test_reset_phase;
  function new(fy_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    fy_axi_txn write_txn;
    fy_axi_txn read_txn;
    fy_axi_txn check_txn;
    logic [AXI_ADDR_W-1:0] addr;
    int port;
    int rounds;
    string released;
    setup();
    background();
    rounds = 2 * env.num_ports;
    for (int round = 0; round < rounds; round++) begin
      port = round % env.num_ports;
      random_delay(1000, 3000);
      wait_in_flight(port);
      at_cclk_phase((cclk_period_ps() * round) / rounds);
      env.axi_vif[port].aresetn = 1'b0;
      random_delay(20, 200);
      env.ctrl_reset_assert();
      random_delay(100, 600);
      env.rst_vif.cresetn = 1'b1;
      // Half the rounds release the port during initialization, half after it
      released = (round % 2 == 0) ? "during" : "after";
      if (round % 2 == 0) begin
        random_delay(20, 300);
      end else begin
        #1us;
        while (env.ctrl_in_init) #100ns;
        random_delay(0, 2000);
      end
      env.axi_vif[port].aresetn = 1'b1;

      addr = block_addr(port % 2, 60 + round, 33);
      first_access(port, addr, addr, write_txn, read_txn);
      env.master[port].wait_done(read_txn);
      if (write_txn != null) env.master[port].wait_done(write_txn);
      if ((write_txn != null && write_txn.bresp != RESP_OKAY) || read_txn.rresp[0] != RESP_OKAY) begin
        fy_tb_log::error("reset-ctrl-in-port", $sformatf(
                         "first access of port %0d after both resets: BRESP %0d, RRESP %0d",
                         port,
                         write_txn != null ? write_txn.bresp : RESP_OKAY,
                         read_txn.rresp[0]
                         ));
      end
      if (write_txn != null) env.read_block((port + 1) % env.num_ports, addr, check_txn, 6'h25);
      fy_tb_log::info("reset-ctrl-in-port", $sformatf(
                      "port %0d out of both resets, released %s initialization", port, released));
    end
    end_background();
    foreach (pages[k]) env.fill(pages[k], 4096);
    random_traffic(pages, 100, 70, 8);
  endtask
endclass

// PORT RESET WITH CCLK STOPPED
// Both channels are put in self-refresh by command with every port idle, so
// the clock stops. A port reset must start the clock without an SRX, finish
// its handshake and let the clock stop again, once on assertion and once on
// release. Traffic offered afterwards wakes the block.
class fy_test_reset_port_clkstop extends fy_test_reset;
  localparam logic [31:0] CmdSrEnter = 32'h2;
  localparam time AclkCycles4 = 4 * 3128ps;
  int unsigned wakes_on_reset;
  int unsigned wakes_on_release;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = env.num_ports;
  endfunction

  task wait_clock(bit running, time limit, output bit reached);
    time started;
    started = $time;
    while (env.clk_vif.running !== running && $time - started < limit) #10ns;
    reached = (env.clk_vif.running === running);
  endtask

  function int unsigned srx_count();
    return env.device[0].n_srx + env.device[1].n_srx;
  endfunction

  function bit both_in_self_refresh();
    return env.device[0].self_refresh && env.device[1].self_refresh;
  endfunction

  task round(int port);
    bit reached;
    int unsigned srx_before;
    time fell;
    time woke;
    fy_axi_txn read_txn;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;

    env.wait_all_idle();
    #2us;
    env.reg_write(REG_CMD, CmdSrEnter);
    wait_clock(0, 50us, reached);
    if (!reached || !both_in_self_refresh()) begin
      fy_tb_log::error(
          "reset-clkstop", $sformatf(
          "port %0d round: no self-refresh with cclk stopped 50 us after the command", port));
      return;
    end
    srx_before = srx_count();
    #1us;
    if (env.clk_vif.running !== 1'b0) begin
      fy_tb_log::error("reset-clkstop", "cclk running in self-refresh with no wake source");
    end

    // Assertion
    fell = $time;
    env.axi_vif[port].aresetn = 1'b0;
    while (env.clk_vif.wake !== 1'b1 && $time - fell < 5us) #100ps;
    woke = $time;
    if (env.clk_vif.wake !== 1'b1) begin
      fy_tb_log::error("reset-clkstop", $sformatf(
                       "wake_o stayed low 5 us after port %0d reset", port));
    end else begin
      if (woke - fell > AclkCycles4) begin
        fy_tb_log::error(
            "reset-clkstop", $sformatf(
            "wake_o rose %0t after aresetn[%0d] fell, more than four aclk cycles", woke - fell, port
            ));
      end
      wait_clock(1, 5us, reached);
      if (reached) wakes_on_reset++;
      else fy_tb_log::error("reset-clkstop", "cclk did not run after wake_o rose");
    end
    wait_clock(0, 20us, reached);
    if (!reached)
      fy_tb_log::error("reset-clkstop", $sformatf(
                       "cclk still running 20 us after port %0d reset", port));
    if (srx_count() != srx_before || !both_in_self_refresh()) begin
      fy_tb_log::error("reset-clkstop", $sformatf(
                       "self-refresh left for the reset of port %0d alone", port));
    end
    #1us;

    // Release
    env.axi_vif[port].aresetn = 1'b1;
    wait_clock(1, 5us, reached);
    if (reached) wakes_on_release++;
    else
      fy_tb_log::error("reset-clkstop", $sformatf(
                       "cclk did not run after the release of port %0d", port));
    wait_clock(0, 20us, reached);
    if (!reached)
      fy_tb_log::error("reset-clkstop", $sformatf(
                       "cclk still running 20 us after the release of port %0d", port));
    if (srx_count() != srx_before || !both_in_self_refresh()) begin
      fy_tb_log::error("reset-clkstop", $sformatf(
                       "self-refresh left for the release of port %0d alone", port));
    end

    // Traffic on request
    addr = block_addr(port % 2, 70 + port, 34);
    data = fy_random_data();
    if (!env.read_only[port]) begin
      env.write_block(port, addr, data, 6'h26);
      if (env.last_txn.bresp != RESP_OKAY) begin
        fy_tb_log::error("reset-clkstop", $sformatf(
                         "write of port %0d after its reset: BRESP %0d", port, env.last_txn.bresp));
      end
    end else begin
      env.write_block(env.writer(port), addr, data, 6'h26);
    end
    env.read_block(port, addr, read_txn, 6'h27);
    if (read_txn.rresp[0] != RESP_OKAY || read_txn.rdata[0] !== data) begin
      fy_tb_log::error("reset-clkstop", $sformatf(
                       "read of port %0d after its reset: resp %0d, data %s",
                       port,
                       read_txn.rresp[0],
                       read_txn.rdata[0] === data ? "as written" : "differs"
                       ));
    end
    if (srx_count() == srx_before) begin
      fy_tb_log::error("reset-clkstop", "traffic completed without an SRX");
    end
  endtask

  virtual task body();
    wakes_on_reset   = 0;
    wakes_on_release = 0;
    env.bringup();
    for (int port = 0; port < env.num_ports; port++) round(port);
    $display(
        "FIGURE reset-port-clkstop: %0d port resets in self-refresh with cclk stopped, cclk woken by %0d resets and %0d releases",
        env.num_ports, wakes_on_reset, wakes_on_release);
    if (wakes_on_reset != env.num_ports || wakes_on_release != env.num_ports) begin
      fy_tb_log::error("reset-clkstop", "not every reset and release woke the clock");
    end
  endtask
endclass

// SWITCH WITH REFRESH AT ITS POSTPONE LIMIT
// Ports 0 to 2 flood channel 0 with writes as in the loaded switch test,
// which keeps the write queue past WR_HIGH. The last port keeps urgent reads
// on the bank the refresh order visits next and the two after it, on rows
// that miss, so the refresh of that bank waits until eight are owed.
// The switch is requested a fifth of a refresh interval before the device
// model counts eight owed. An urgent refresh is served within a few cycles,
// so a request made once eight are owed would only reach the controller
// after that refresh. A fifth of an interval ahead, the eighth comes due
// while the switch stops admission and before it settles the credit.
class fy_test_switch_reflimit extends fy_test_switch_loaded;
  bit drain;
  int unsigned read_rows = 4;
  longint wait_limit = 400000;  // cclk cycles to reach the limit
  real request_lead = 0.2;  // refresh intervals
  real owed_in_switch;  // most owed from the request to SRE
  bit watching;

  function new(fy_tb_env env, bit drain);
    super.new(env);
    this.drain  = drain;
    min_checked = 100;
  endfunction

  // Reads on channel 0 to the next banks in refresh order.
  task urgent_reader(int port);
    fork
      begin
        int unsigned serial;
        serial = 0;
        streams_running++;
        while (!stop_streams) begin
          while (env.master[port].pending() < 12 && !stop_streams) begin
            fy_axi_txn txn;
            int bank;
            bank = (env.device[0].next_refresh_bank() + int'(serial % 3)) % NUM_BANKS;
            txn = new();
            txn.write = 0;
            txn.id = AXI_ID_W'(serial % 8);
            txn.addr = {
              16'(16'h0C00 + (serial / 3) % read_rows),
              2'(bank),
              5'd0,
              1'b0,
              2'(bank >> 2),
              1'(serial / 3),
              5'h0
            };
            txn.len = 0;
            env.master[port].submit(txn);
            serial++;
          end
          @(negedge env.axi_vif[port].aclk);
        end
        streams_running--;
      end
    join_none
  endtask

  // Most refreshes owed on channel 0 from now to the next SRE
  task watch_owed();
    int sre_seen;
    sre_seen = mon.sre_cycles[0].size();
    owed_in_switch = env.device[0].refresh_owed;
    watching = 1;
    fork
      begin
        while (watching && mon.sre_cycles[0].size() == sre_seen) begin
          @(posedge env.clk_vif.cclk);
          #1;
          if (env.device[0].refresh_owed > owed_in_switch) begin
            owed_in_switch = env.device[0].refresh_owed;
          end
        end
        watching = 0;
      end
    join_none
  endtask

  virtual task body();
    int target;
    int unsigned w_beats;
    int unsigned wr_before;
    int seen;
    real owed_at_request;
    real owed_at_start;
    real owed_max;
    longint waited;
    string mode;
    env.bringup();
    start_monitor();
    ensure_sp0();
    saturate_ports();
    set_drain(drain);
    target = drain ? 2 : 1;
    mode   = drain ? "drain" : "hold";

    // Prefill the read rows so every read is checked
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int row = 0; row < int'(read_rows); row++) begin
        env.fill({16'(16'h0C00 + row), 2'(bank), 5'd0, 1'b0, 2'(bank >> 2), 6'h0}, 64);
      end
    end

    // Every read urgent at once and able to hold its row after one cycle in
    // the queue, because a deadline alone never holds a row. A deadline gives
    // a general port no precedence at admission, so the reader's weight keeps
    // its reads in the queue beside the floods.
    env.reg_write(REG_URGENCY, {16'd1, 8'h0, 8'd4});
    set_port_reg(env.num_ports - 1, REG_PORT_DEADLINE, 32'd1);
    set_port_reg(env.num_ports - 1, REG_QOS_WEIGHT, {18'h0, 6'd16, 8'd8});

    flood_txns.delete();
    flood_beats_done = 0;
    wr_before = env.device[0].n_wr;
    owed_at_start = env.device[0].refresh_owed;
    for (int port = 0; port < env.num_ports - 1; port++) flood(port);
    urgent_reader(env.num_ports - 1);

    // Wait until eight are nearly owed with the write backlog past WR_HIGH
    waited  = 0;
    w_beats = 0;
    while (waited < wait_limit) begin
      fy_axi_txn open_txns[$];
      w_beats = 0;
      foreach (flood_txns[j]) begin
        if (flood_txns[j].w_sent == flood_txns[j].beats()) begin
          flood_beats_done += flood_txns[j].beats();
        end else begin
          open_txns.push_back(flood_txns[j]);
          w_beats += flood_txns[j].w_sent;
        end
      end
      flood_txns = open_txns;
      w_beats = flood_beats_done + w_beats - (env.device[0].n_wr - wr_before);
      if (env.device[0].refresh_owed >= 8.0 - request_lead && w_beats >= 48) break;
      wait_cycles(4);
      waited += 4;
    end
    owed_at_request = env.device[0].refresh_owed;
    owed_max = env.device[0].refresh_owed_max;
    seen = mon.done_records.size();
    watch_owed();
    switch_to(target, 1);
    watching = 0;
    for (int k = 0; k < 400 && mon.done_records.size() == seen; k++) #100ns;

    $display(
        "FIGURE switch-reflimit-%s: refresh owed on channel 0 %0.2f when the stimulus began, %0.2f at the switch request %0d cycles later, most before it %0.2f, most from the request to SRE %0.2f (limit 8), write beats taken and not yet written %0d (WR_HIGH 32)",
        mode, owed_at_start, owed_at_request, waited, owed_max, owed_in_switch, w_beats);
    if (owed_in_switch < 8.0) begin
      fy_tb_log::error("switch-reflimit", $sformatf(
                       "refresh owed reached only %0.2f of 8 from the switch request to SRE",
                       owed_in_switch));
    end
    if (w_beats < 48) begin
      fy_tb_log::error("switch-reflimit", $sformatf(
                       "only %0d write beats waiting at the switch request", w_beats));
    end
    if (mon.done_records.size() == seen) begin
      fy_tb_log::error("switch-reflimit", "switch not measured");
      mon.current = null;
    end else begin
      fy_tb_log::info("switch-reflimit", mon.done_records[$].describe());
    end
    end_streams();
    summarize({"switch-reflimit-", mode}, drain);

    // Written blocks read back
    foreach (flood_blocks[k]) begin
      fy_axi_txn txn;
      if (k % 8 != 0) continue;
      txn = new();
      txn.write = 0;
      txn.addr = flood_blocks[k];
      txn.len = 1;
      env.master[k%env.num_ports].submit(txn);
    end
    env.wait_all_idle();
  endtask
endclass

// RESET TEST SELECTION
function automatic fy_test fy_make_reset_test(string name, fy_tb_env env);
  fy_test_overlap overlap;
  fy_test_reset_port_phase port_phase;
  fy_test_reset_ctrl_phase ctrl_phase;
  fy_test_reset_ctrl_in_port ctrl_in_port;
  fy_test_reset_port_clkstop port_clkstop;
  fy_test_switch_reflimit reflimit;
  case (name)
    "overlap": begin
      overlap = new(env);
      return overlap;
    end
    "reset-port-phase": begin
      port_phase = new(env);
      return port_phase;
    end
    "reset-ctrl-phase": begin
      ctrl_phase = new(env);
      return ctrl_phase;
    end
    "reset-ctrl-in-port": begin
      ctrl_in_port = new(env);
      return ctrl_in_port;
    end
    "reset-port-clkstop": begin
      port_clkstop = new(env);
      return port_clkstop;
    end
    "switch-reflimit-hold": begin
      reflimit = new(env, 0);
      return reflimit;
    end
    "switch-reflimit-drain": begin
      reflimit = new(env, 1);
      return reflimit;
    end
    default: return fy_make_feature_test(name, env);
  endcase
endfunction
