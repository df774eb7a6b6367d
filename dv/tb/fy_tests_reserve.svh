// Frame of the real-time reserve tests of P3RT. Every register keeps its
// reset value unless a test names it, so PAGE.RT_RESERVE is 16, and
// WATERMARK has WR_HIGH 24 and WR_LOW 8. The real-time reads use rows 0x0200
// and up, port 0 rows 0x0400 to 0x04FF and port 1 rows 0x0500 to 0x05FF.
class fy_test_reserve extends fy_test_rt;
  localparam int unsigned WrHigh = WM_WR_HIGH;  // reset value
  localparam logic [15:0] RtRowBase = 16'h0200;

  fy_share_watch rows;
  fy_drain_trace trace;
  realtime rt_aclk_period;

  function new(fy_tb_env env);
    super.new(env);
    use_reset_settings();
  endfunction

  task setup_reserve(string name);
    env.bringup();
    start_monitor();
    ensure_sp0();
    if (!is_p3rt()) fy_tb_log::error(name, "needs the real-time port of P3RT");
    watch = new(env);
    watch.run();
    rows = new(env);
    rows.row_base[RtPort] = 32'(RtRowBase);
    rows.row_count = 256;
    trace = new(env, rows);
    trace.run();
    saturate_ports();
    @(posedge env.axi_vif[RtPort].aclk);
    rt_aclk_period = $realtime;
    @(posedge env.axi_vif[RtPort].aclk);
    rt_aclk_period = $realtime - rt_aclk_period;
  endtask

  // Write phases on ch in [from_t, to_t). A phase runs from the RD before a
  // run of WRs, or from_t, to the RD after it, or to_t, so it holds the
  // drain and both turnarounds. Gives their number and their lengths.
  function int unsigned write_phases(int ch, time from_t, time to_t, output string spans);
    int unsigned count;
    time phase_from;
    bit in_run;
    phase_from = from_t;
    in_run = 0;
    count = 0;
    spans = "";
    foreach (trace.columns[ch][k]) begin
      if (trace.columns[ch][k].t >= to_t) break;
      if (trace.columns[ch][k].t < from_t) continue;
      if (trace.columns[ch][k].write) begin
        in_run = 1;
      end else begin
        if (in_run) begin
          if (count > 0) spans = {spans, " "};
          spans = {spans, $sformatf("%0.0f", cycles_of(trace.columns[ch][k].t - phase_from))};
          count++;
        end
        in_run = 0;
        phase_from = trace.columns[ch][k].t;
      end
    end
    if (in_run) begin
      if (count > 0) spans = {spans, " "};
      spans = {spans, $sformatf("%0.0f+", cycles_of(to_t - phase_from))};
      count++;
    end
    return count;
  endfunction

  // Single-beat or burst writes of port 1 with full strobes, then every WR
  // at the PHY, so the queues hold none of them when the measured traffic
  // starts.
  task prefill(string name, logic [AXI_ADDR_W-1:0] blocks[$], int beats);
    fy_axi_txn txns[$];
    fy_axi_txn txn;
    int unsigned wr_before;
    time started;
    wr_before = env.device[0].n_wr + env.device[1].n_wr;
    foreach (blocks[k]) begin
      txn = new();
      txn.write = 1;
      txn.id = 6'h3D;
      txn.addr = blocks[k];
      txn.len = AXI_LEN_W'(beats - 1);
      txn.fill_payload(0);
      env.master[1].submit(txn);
      txns.push_back(txn);
    end
    foreach (txns[k]) env.master[1].wait_done(txns[k]);
    started = $time;
    while (env.device[0].n_wr + env.device[1].n_wr - wr_before < blocks.size() * beats &&
           $time - started < 50us) begin
      #100ns;
    end
    if (env.device[0].n_wr + env.device[1].n_wr - wr_before < blocks.size() * beats) begin
      fy_tb_log::error(name, $sformatf(
                       "%0d fill beats written, %0d WRs seen 50 us after the last B",
                       blocks.size() * beats, env.device[0].n_wr + env.device[1].n_wr - wr_before));
    end
  endtask
endclass

// REAL-TIME READS THAT MEET TWO WRITE DRAINS
// The real-time port has QOS_RATE 0x0080, QOS_BURST 128 and RT_LIMIT 32, so
// L is 32 and a full bucket lets it accept 96 beats at once. Everything else
// keeps its reset value, with refresh on and HASH_EN clear.
//
// Port 0 writes single beats to bank 1 of bank group 1 on channel 0, each in
// another row, and keeps offering. Its writes fill the queue with row misses
// of one bank, which reaches WR_HIGH, and the channel drains. A round waits
// until the lower bound of the queued writes (B seen less WR issued) is
// WR_HIGH (24) and a WR was the last column command within 40 cycles. The
// real-time port then accepts four 8-beat INCR reads in consecutive cycles,
// each in the first 256 bytes of its own 4 KB page from 0x02000000, so 32
// requests go to channel 0 at once. Those that find no free entry wait for
// entries to leave. Port 0 keeps writing, so the writes refill behind them.
//
// Every read must complete within 300 cycles and within the latency budget,
// which allows for one drain. The write phases between the AR handshake and
// the last R beat of each read are reported with their lengths, each from
// the RD before its WRs to the RD after them. Rounds start at a random point
// of the drain, each with a full bucket.
class fy_test_rt_two_drains extends fy_test_reserve;
  localparam string Name = "rt-two-drains";
  localparam logic [15:0] RtRate = 16'h0080;
  localparam logic [15:0] RtBurst = 16'd128;
  localparam int ReadBeats = 8;
  localparam int ReadsPerRound = 4;
  localparam real RecentWr = 40.0;  // cycles
  localparam logic [15:0] WriteRowFirst = 16'h0420;
  localparam int unsigned WriteRows = 224;
  int rounds = 16;

  fy_axi_txn writes[$];  // of port 0, in AW order
  int unsigned writes_done;  // prefix of writes with their B
  bit writing;
  time bucket_full_at;

  function new(fy_tb_env env);
    super.new(env);
    rt_limit = 32;
    void'($value$plusargs("reserve_rounds=%d", rounds));
    min_checked = rounds * ReadsPerRound * ReadBeats;
  endfunction

  function logic [AXI_ADDR_W-1:0] rt_block(int unsigned n);
    return {RtRowBase, 16'h0} + 32'(4096 * n);
  endfunction

  // Writes with their B less the WRs in the rows of port 0. At least this
  // many writes are queued on channel 0.
  function int queued_lower();
    while (writes_done < writes.size() && writes[writes_done].done) writes_done++;
    return int'(writes_done) - int'(trace.area_wr[0]);
  endfunction

  task write_stream();
    writing = 1;
    writes_done = 0;
    fork
      begin
        int unsigned serial;
        fy_axi_txn txn;
        serial = 0;
        streams_running++;
        while (writing) begin
          if (env.master[0].pending() < 24) begin
            txn = new();
            txn.write = 1;
            txn.id = AXI_ID_W'(serial % 16);
            txn.addr = {16'(WriteRowFirst + serial % WriteRows), 2'd1, 5'($urandom), 1'b0, 2'd1,
                        1'($urandom), 5'h0};
            txn.len = 0;
            txn.fill_payload(0);
            writes.push_back(txn);
            env.master[0].submit(txn);
            serial++;
          end
          @(negedge env.axi_vif[0].aclk);
        end
        streams_running--;
      end
    join_none
  endtask

  virtual task body();
    logic [AXI_ADDR_W-1:0] blocks[$];
    fy_axi_txn round_reads[$];
    fy_axi_txn all_reads[$];
    fy_axi_txn txn;
    longint last;
    bit was_write;
    int queued;
    int unsigned reached;
    int unsigned consecutive;
    int unsigned runs;
    int unsigned longest;
    int unsigned total;
    int unsigned phases;
    int unsigned most_phases;
    int unsigned two_phases;
    int unsigned over_budget;
    int unsigned over_limit;
    real since_wr;
    real cycles;
    real spread;
    real worst;
    string text;
    string spans;
    time started;

    setup_reserve(Name);
    read_latency_budget();
    for (int n = 0; n < rounds * ReadsPerRound; n++) blocks.push_back(rt_block(n));
    prefill(Name, blocks, ReadBeats);
    program_display();
    set_port_reg(RtPort, REG_QOS_RATE, {16'h0, RtRate});
    set_port_reg(RtPort, REG_QOS_BURST, {16'h0, RtBurst});
    wait_cycles(longint'(RtBurst) * 256 / longint'(RtRate) + 8);
    bucket_full_at = $time;
    figure(Name, $sformatf(
           "QOS_RATE 0x%04h, QOS_BURST %0d, RT_LIMIT %0d, latency budget of an %0d-beat read %0d cycles (DRAIN_CYCLES %0d, tRTW %0d, tWTR %0d)",
           RtRate, RtBurst, rt_limit, ReadBeats, latency_budget(ReadBeats),
           drain_cycles, t_rtw, t_wtr));

    write_stream();
    wait_cycles(2000);

    reached = 0;
    consecutive = 0;
    most_phases = 0;
    two_phases = 0;
    over_budget = 0;
    over_limit = 0;
    worst = 0;
    for (int round = 0; round < rounds; round++) begin
      wait_cycles(fy_urand_range(0, 60));
      started = $time;
      do begin
        @(posedge env.clk_vif.cclk);
        last = trace.last_column(0, was_write);
        queued = queued_lower();
        since_wr = (last >= 0) ? cycles_of($time - time'(last)) : -1.0;
      end while (!(queued >= int'(WrHigh) && was_write && since_wr >= 0 &&
                   since_wr < RecentWr) && $time - started < 20us);
      if (queued < int'(WrHigh) || !was_write || since_wr < 0 || since_wr >= RecentWr) begin
        fy_tb_log::error(Name, $sformatf(
                         "round %0d: for 20 us no drain with the queue full of writes (writes queued at least %0d, last column command a %s %0.0f cycles ago)",
                         round, queued, was_write ? "WR" : "RD", since_wr));
        continue;
      end
      reached++;

      round_reads.delete();
      for (int k = 0; k < ReadsPerRound; k++) begin
        txn = new();
        txn.write = 0;
        txn.id = AXI_ID_W'(k);
        txn.addr = blocks[round*ReadsPerRound+k];
        txn.len = AXI_LEN_W'(ReadBeats - 1);
        env.master[RtPort].submit(txn);
        round_reads.push_back(txn);
        all_reads.push_back(txn);
      end
      foreach (round_reads[k]) env.master[RtPort].wait_done(round_reads[k]);

      // Latency, budget and drains met per read
      spread = real'(round_reads[ReadsPerRound-1].t_addr - round_reads[0].t_addr) /
          rt_aclk_period;
      if (spread < real'(ReadsPerRound) - 0.5) consecutive++;
      text = "";
      foreach (round_reads[k]) begin
        cycles = latency_cycles(round_reads[k]);
        if (cycles > worst) worst = cycles;
        trace.write_runs(0, round_reads[k].t_addr, round_reads[k].t_done, runs, longest, total);
        phases = write_phases(0, round_reads[k].t_addr, round_reads[k].t_done, spans);
        if (phases > most_phases) most_phases = phases;
        if (phases >= 2) two_phases++;
        if (phases == 0) spans = "none";
        if (k > 0) text = {text, "; "};
        text = {
          text,
          $sformatf(
              "read %0d %0.1f cycles, %0d WRs, write phases of %s cycles", k, cycles, total, spans
          )
        };
        if (cycles > LatencyLimit) begin
          over_limit++;
          fy_tb_log::error(Name, $sformatf(
                           "round %0d read %0d took %0.1f cycles (limit %0.0f), %0d WRs in write phases of %s cycles before its last beat",
                           round, k, cycles, LatencyLimit, total, spans));
        end
        if (cycles > real'(latency_budget(ReadBeats))) begin
          over_budget++;
          fy_tb_log::error(Name, $sformatf(
                           "round %0d read %0d took %0.1f cycles, above its latency budget of %0d, %0d WRs in write phases of %s cycles before its last beat",
                           round, k, cycles, latency_budget(ReadBeats), total, spans));
        end
      end
      figure(Name, $sformatf(
             "round %0d: writes queued at least %0d, last WR %0.0f cycles before the first AR, ARs over %0.0f aclk cycles: %s (budget %0d)",
             round, queued, since_wr, spread + 1.0, text, latency_budget(ReadBeats)));

      // The bucket refills at half a token per cycle
      wait_cycles(300);
    end
    writing = 0;
    end_streams();

    figure(Name, $sformatf(
           "%0d of %0d rounds at a full queue in a drain, %0d with the four ARs in consecutive cycles, %0d reads measured, %0d above the budget of %0d and %0d above %0.0f cycles, worst %0.1f cycles, %0d reads met two or more write phases, at most %0d",
           reached, rounds, consecutive, all_reads.size(), over_budget, latency_budget(ReadBeats),
           over_limit, LatencyLimit, worst, two_phases, most_phases));
    if (reached == 0) fy_tb_log::error(Name, "no round reached a full queue in a drain");
    if (all_reads.size() == 0) fy_tb_log::error(Name, "no real-time read measured");
    check_within_budget(Name, all_reads, RtRate, RtBurst, bucket_full_at);
    report_latency(Name, all_reads, 0);
  endtask
endclass

// GENERAL PORTS BEHIND A READ THAT WAITS ON A QUEUED WRITE
// URGENCY.QUEUE_WAIT is 0, so neither waiting bound applies, and RT_LIMIT
// is 64. Everything else keeps its reset value. The real-time port streams
// single-beat reads through the channel-0 blocks of one 64 KB row from
// 0x02000000 for the whole test, with more reads offered than RT_LIMIT lets
// in. Its bucket keeps its reset values, a token per cycle, and the port
// asks only channel 0, which admits one request per cycle, so the port stays
// within budget and each of its reads is urgent.
//
// Port 0 writes 31 single beats W1 to W31 to blocks of channel 0 and waits
// for their B, then reads the block of W1 (R). Port 1 then offers eight
// single-beat writes and eight single-beat reads on channel 0, 400 cycles
// after the AR handshake of R. R must return the data of W1, and every
// request of ports 0 and 1 must complete. The starvation bound serves every
// port, and here a generous form of it is checked: each general request must
// complete within 20,000 cycles of its address handshake. The test ends with
// a failure as soon as one does not. +rt_queue_wait=1024 runs the same case
// at the reset QUEUE_WAIT, and +gen_bound sets another bound in cycles, to
// see the failure path.
class fy_test_gen_stall_reserve extends fy_test_reserve;
  localparam string Name = "gen-stall-reserve";
  localparam int Writes = 31;
  localparam int PortOneRequests = 16;
  localparam int RtBlocks = 128;  // channel-0 blocks of one row
  localparam longint AdmitWait = 400;  // STARVE_BOUND, 3 and the crossing, rounded up

  real general_bound = 20000.0;  // cycles from the address handshake
  fy_axi_txn general[$];  // requests of ports 0 and 1 in the measured part
  time offered_at[longint unsigned];  // by serial
  fy_axi_txn rt_phase[$];

  // GENERAL PROGRESS
  bit metering;
  longint longest_out;  // cycles with a general request outstanding and none completing
  longint longest_out_from;

  function new(fy_tb_env env);
    super.new(env);
    queue_wait = 0;
    void'($value$plusargs("rt_queue_wait=%d", queue_wait));
    rt_limit = 64;
    min_checked = 200;
    void'($value$plusargs("gen_bound=%f", general_bound));
  endfunction

  function logic [AXI_ADDR_W-1:0] rt_block(int unsigned n);
    return {RtRowBase, 16'h0} + 32'(512 * (n % RtBlocks));
  endfunction

  function logic [AXI_ADDR_W-1:0] write_block_addr(int n);
    return {16'(16'h0420 + n), 2'(n), 5'(n), 1'b0, 2'(1 + n % 3), 1'b0, 5'h0};
  endfunction

  function logic [AXI_ADDR_W-1:0] port_one_block(int n, bit written_here);
    return {16'(written_here ? 32'h0530 + n : 32'h0510 + n), 2'(n), 5'(3 * n), 1'b0, 2'(n),
            1'b0, 5'h0};
  endfunction

  task offer(int port, fy_axi_txn txn);
    offered_at[txn.serial] = $time;
    env.master[port].submit(txn);
    general.push_back(txn);
  endtask

  task rt_reads();
    fork
      begin
        int unsigned serial;
        fy_axi_txn txn;
        serial = 0;
        streams_running++;
        while (!stop_streams) begin
          while (env.master[RtPort].pending() < 80 && !stop_streams) begin
            txn = new();
            txn.write = 0;
            txn.id = AXI_ID_W'(serial % 8);
            txn.addr = rt_block(serial);
            txn.len = 0;
            env.master[RtPort].submit(txn);
            rt_phase.push_back(txn);
            serial++;
          end
          @(negedge env.axi_vif[RtPort].aclk);
        end
        streams_running--;
      end
    join_none
  endtask

  // Longest stretch of controller cycles in which ports 0 and 1 held an
  // accepted request and none of their requests completed.
  task meter_general();
    metering = 1;
    longest_out = 0;
    longest_out_from = -1;
    fork
      begin
        longint completed;
        longint since;
        longint now;
        completed = -1;
        since = -1;
        while (metering) begin
          @(posedge env.clk_vif.cclk);
          now = mon.cycle();
          if (longint'(env.master[0].n_completed + env.master[1].n_completed) != completed ||
              env.master[0].in_flight.size() + env.master[1].in_flight.size() == 0) begin
            completed = longint'(env.master[0].n_completed + env.master[1].n_completed);
            since = now;
          end else if (now - since > longest_out) begin
            longest_out = now - since;
            longest_out_from = since;
          end
        end
      end
    join_none
  endtask

  // Waits until every general request has completed. A request that has
  // not, 20,000 cycles after its address handshake or after it was offered
  // if the port has not taken it, ends the test.
  task wait_general(output bit stalled);
    real age;
    bit all_done;
    string since;
    stalled = 0;
    do begin
      #100ns;
      all_done = 1;
      foreach (general[k]) begin
        if (general[k].done) continue;
        all_done = 0;
        age = cycles_of($time - (general[k].addr_done ? general[k].t_addr :
                                 offered_at[general[k].serial]));
        if (age > general_bound) begin
          if (general[k].addr_done) since = "address handshake";
          else since = "offer, never accepted";
          fy_tb_log::error(Name, $sformatf(
                           "port %0d request %s not complete %0.0f cycles after its %s (bound %0.0f)",
                           general[k].port, general[k].describe(), age, since, general_bound));
          stalled = 1;
        end
      end
    end while (!all_done && !stalled);
  endtask

  function int unsigned unwritten_at(logic [AXI_ADDR_W-1:0] blocks[$], time t);
    int unsigned count;
    longint first;
    count = 0;
    foreach (blocks[k]) begin
      first = watch.first_wr_after(blocks[k], 0);
      if (first < 0 || first > longint'(t)) count++;
    end
    return count;
  endfunction

  function string read_state(fy_axi_txn txn);
    if (!txn.addr_done) return "not accepted";
    if (!txn.done) return "outstanding";
    return $sformatf("returned after %0.0f cycles", latency_cycles(txn));
  endfunction

  function string latency_range(int port, bit write);
    real cycles;
    real worst;
    real sum;
    int unsigned count;
    worst = 0;
    sum = 0;
    count = 0;
    foreach (general[k]) begin
      if (general[k].port != port || general[k].write != write || !general[k].done) continue;
      cycles = cycles_of(general[k].t_done - general[k].t_addr);
      sum += cycles;
      count++;
      if (cycles > worst) worst = cycles;
    end
    if (count == 0) return "none completed";
    return $sformatf("%0d completed, mean %0.0f, worst %0.0f cycles", count, sum / count, worst);
  endfunction

  // Figures of the case, then the end of the test if a request stalled.
  task conclude(bit stalled, logic [AXI_ADDR_W-1:0] w_blocks[$], fy_axi_txn read_txn);
    int unsigned rt_done;
    longint w1_wr;
    real rt_worst;
    metering = 0;
    w1_wr = watch.first_wr_after(w_blocks[0], 0);
    if (read_txn != null) begin
      figure(Name, $sformatf(
             "R: AR handshake with %0d of the 31 writes not yet written at the PHY, W1 written %s, R %s",
             read_txn.addr_done ? unwritten_at(w_blocks, read_txn.t_addr) : Writes,
             w1_wr < 0 ? "never" : w1_wr < longint'(read_txn.t_addr) ? $sformatf(
             "%0.0f cycles before the AR of R", cycles_of(read_txn.t_addr - time'(w1_wr))) :
             $sformatf(
             "%0.0f cycles after the AR of R", cycles_of(time'(w1_wr) - read_txn.t_addr)),
             read_state(read_txn)));
    end
    figure(Name, $sformatf(
           "port 0 writes: %s; port 0 read: %s; port 1 writes: %s; port 1 reads: %s",
           latency_range(0, 1), latency_range(0, 0), latency_range(1, 1), latency_range(1, 0)));
    figure(Name, $sformatf(
           "%0d of the 31 writes still unwritten at the PHY, general ports kept out for at most %0d cycles with a request accepted, from cycle %0d",
           unwritten_at(w_blocks, $time), longest_out, longest_out_from));
    rt_done = 0;
    rt_worst = 0;
    foreach (rt_phase[k]) begin
      if (!rt_phase[k].done) continue;
      rt_done++;
      if (latency_cycles(rt_phase[k]) > rt_worst) rt_worst = latency_cycles(rt_phase[k]);
    end
    figure(Name, $sformatf(
           "real-time reads completed %0d, worst %0.0f cycles; WRs in the rows of the general ports on channel 0 %0d",
           rt_done, rt_worst, trace.area_wr[0]));
    if (stalled) begin
      fy_tb_log::error(Name, "general ports kept out of channel 0, test ended");
      env.finish();
    end
  endtask

  virtual task body();
    logic [AXI_ADDR_W-1:0] fills[$];
    logic [AXI_ADDR_W-1:0] w_blocks[$];
    logic [AXI_DATA_W-1:0] w1_data;
    fy_axi_txn w_txns[$];
    fy_axi_txn read_txn;
    fy_axi_txn txn;
    logic [31:0] urgency;
    logic [31:0] limit;
    bit stalled;
    time started;

    setup_reserve(Name);
    for (int n = 0; n < RtBlocks; n++) fills.push_back(rt_block(n));
    for (int n = 0; n < PortOneRequests / 2; n++) fills.push_back(port_one_block(n, 0));
    prefill(Name, fills, 1);
    env.reg_write(REG_URGENCY, {16'(queue_wait), 8'h0, 8'd4});
    env.reg_write(RegRtLimit, 32'(rt_limit));
    env.reg_read(REG_URGENCY, urgency);
    env.reg_read(RegRtLimit, limit);
    if (urgency !== {16'(queue_wait), 8'h0, 8'd4} || limit[8:0] !== 9'(rt_limit)) begin
      fy_tb_log::error(Name, $sformatf("URGENCY reads %08h, RT_LIMIT %08h", urgency, limit));
    end
    #1us;
    figure(Name, $sformatf(
           "URGENCY reads %08h (QUEUE_WAIT %0d, THRESH %0d), RT_LIMIT %0d, real-time QoS at reset values",
           urgency, urgency[31:16], urgency[7:0], limit[8:0]));

    // Real-time stream
    rt_reads();
    meter_general();
    wait_cycles(1000);

    // W1 to W31 and their B
    for (int n = 0; n < Writes; n++) begin
      w_blocks.push_back(write_block_addr(n));
      watch.watch(w_blocks[n]);
      txn = new();
      txn.write = 1;
      txn.id = 6'h10;
      txn.addr = w_blocks[n];
      txn.len = 0;
      txn.fill_payload(0);
      offer(0, txn);
      w_txns.push_back(txn);
    end
    w1_data = w_txns[0].wdata[0];
    wait_general(stalled);
    if (stalled) conclude(stalled, w_blocks, null);
    figure(Name, $sformatf(
           "W1 to W31: last B %0.0f cycles after the first offer, %0d of them not yet written at the PHY",
           cycles_of(w_txns[Writes-1].t_done - offered_at[w_txns[0].serial]),
           unwritten_at(w_blocks, $time)));

    // R, then the requests of port 1
    read_txn = new();
    read_txn.write = 0;
    read_txn.id = 6'h11;
    read_txn.addr = w_blocks[0];
    read_txn.len = 0;
    offer(0, read_txn);
    started = $time;
    while (!read_txn.addr_done && $time - started < 10us) @(negedge env.axi_vif[0].aclk);

    // Port 1 starts once R is surely admitted, so none of its writes can be
    // the 32nd general entry ahead of R.
    wait_cycles(AdmitWait);
    figure(Name, $sformatf(
           "port 1 starts %0d cycles after the AR of R, R %s, %0d of the 31 writes not yet written at the PHY",
           AdmitWait, read_state(read_txn), unwritten_at(w_blocks, $time)));
    for (int n = 0; n < PortOneRequests / 2; n++) begin
      txn = new();
      txn.write = 1;
      txn.id = 6'h12;
      txn.addr = port_one_block(n, 1);
      txn.len = 0;
      txn.fill_payload(0);
      offer(1, txn);
      txn = new();
      txn.write = 0;
      txn.id = 6'h13;
      txn.addr = port_one_block(n, 0);
      txn.len = 0;
      offer(1, txn);
    end

    wait_general(stalled);
    conclude(stalled, w_blocks, read_txn);
    if (read_txn.rresp[0] != RESP_OKAY) begin
      fy_tb_log::error(Name, $sformatf("R: RRESP %0d", read_txn.rresp[0]));
    end
    if (read_txn.rdata[0] !== w1_data) fy_tb_log::error(Name, "R: data other than that of W1");
    end_streams();
  endtask
endclass

// RESERVE TEST SELECTION
function automatic fy_test fy_make_reserve_test(string name, fy_tb_env env);
  fy_test_rt_two_drains two_drains;
  fy_test_gen_stall_reserve gen_stall;
  case (name)
    "rt-two-drains": begin
      two_drains = new(env);
      return two_drains;
    end
    "gen-stall-reserve": begin
      gen_stall = new(env);
      return gen_stall;
    end
    default: return null;
  endcase
endfunction
