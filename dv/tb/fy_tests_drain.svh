// COLUMN COMMAND TRACE
// Every RD and WR of both channels with its time and row, taken from the
// device models after each controller edge.
class fy_drain_trace;
  typedef struct {
    time t;
    bit write;
    logic [ROW_W-1:0] row;
    int bank;  // {bg, bank}
  } column_t;

  fy_tb_env env;
  fy_share_watch rows;
  column_t columns[NUM_CHANNELS][$];
  int unsigned area_wr[NUM_CHANNELS];  // WRs in the write areas so far

  function new(fy_tb_env env, fy_share_watch rows);
    this.env  = env;
    this.rows = rows;
    foreach (area_wr[ch]) area_wr[ch] = 0;
  endfunction

  // Rows 0x20 and up of a general port take only the writes of the drain
  // tests, so no WR of the fills lands there.
  function bit write_area(logic [ROW_W-1:0] row);
    int port;
    port = rows.owner(row);
    return port >= 0 && !env.read_only[port] && row[7:0] >= 8'h20;
  endfunction

  function bit rt_row(logic [ROW_W-1:0] row);
    int port;
    port = rows.owner(row);
    return port >= 0 && env.read_only[port];
  endfunction

  task run();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      automatic int c = ch;
      fork
        forever begin
          @(env.device[c].edge_done);
          on_edge(c);
        end
      join_none
    end
  endtask

  function void on_edge(int ch);
    fy_device dev;
    column_t column;
    dev = env.device[ch];
    if (dev.last_rd == dev.cycle && dev.rd_pipe.size() > 0) begin
      column.t = $time;
      column.write = 0;
      column.row = dev.rd_pipe[$].addr.row;
      column.bank = int'({dev.rd_pipe[$].addr.bg, dev.rd_pipe[$].addr.bank});
      columns[ch].push_back(column);
    end
    if (dev.last_wr == dev.cycle) begin
      column.t = $time;
      column.write = 1;
      column.row = dev.wr_addr.row;
      column.bank = int'({dev.wr_addr.bg, dev.wr_addr.bank});
      columns[ch].push_back(column);
      if (write_area(column.row)) area_wr[ch]++;
    end
  endfunction

  // QUERIES
  // First RD of the real-time rows on ch at or after t, or -1.
  function longint first_rt_rd(int ch, time t);
    foreach (columns[ch][k]) begin
      if (columns[ch][k].t >= t && !columns[ch][k].write && rt_row(columns[ch][k].row)) begin
        return longint'(columns[ch][k].t);
      end
    end
    return -1;
  endfunction

  function int unsigned wr_between(int ch, time from_t, time to_t);
    int unsigned count;
    count = 0;
    foreach (columns[ch][k]) begin
      if (columns[ch][k].t >= from_t && columns[ch][k].t < to_t && columns[ch][k].write) count++;
    end
    return count;
  endfunction

  // Last WR before t, or -1.
  function longint last_wr_before(int ch, time t);
    longint last;
    last = -1;
    foreach (columns[ch][k]) begin
      if (columns[ch][k].t >= t) break;
      if (columns[ch][k].write) last = longint'(columns[ch][k].t);
    end
    return last;
  endfunction

  // Last column command before t, -1 if none.
  function longint last_column_before(int ch, time t, output bit write);
    longint last;
    last = -1;
    write = 0;
    foreach (columns[ch][k]) begin
      if (columns[ch][k].t >= t) break;
      last  = longint'(columns[ch][k].t);
      write = columns[ch][k].write;
    end
    return last;
  endfunction

  // Most recent column command up to now, -1 if none.
  function longint last_column(int ch, output bit write);
    write = 0;
    if (columns[ch].size() == 0) return -1;
    write = columns[ch][$].write;
    return longint'(columns[ch][$].t);
  endfunction

  // Runs of WRs between RDs on ch in [from_t, to_t).
  function void write_runs(int ch, time from_t, time to_t, output int unsigned runs,
                           output int unsigned longest, output int unsigned total);
    int unsigned length;
    runs = 0;
    longest = 0;
    total = 0;
    length = 0;
    foreach (columns[ch][k]) begin
      if (columns[ch][k].t < from_t || columns[ch][k].t >= to_t) continue;
      if (columns[ch][k].write) begin
        if (length == 0) runs++;
        length++;
        total++;
        if (length > longest) longest = length;
      end else begin
        length = 0;
      end
    end
  endfunction
endclass

// Frame of the write-drain tests of P3RT. The ports are set up as in the
// share tests, and the real-time port as in rt-latency (QOS_RATE 0x0080,
// QOS_BURST 128, STARVE_BOUND 256, bucket full before the first read). ARUSER
// 6 against URGENCY.THRESH 8 makes every real-time read urgent from its
// admission. WATERMARK keeps its reset value. The general ports write only
// rows 0x20 to 0xFF of their own row ranges, which no fill touches, so the
// writes queued on a channel can be bounded from the port side:
//   at least the beats whose B was seen, less the WRs in those rows,
//   at most the W beats handshaken, less the same WRs.
class fy_test_drain_frame extends fy_test_share_frame;
  localparam int unsigned WrHigh = WM_WR_HIGH;  // WATERMARK reset values
  localparam int unsigned WrLow = WM_WR_LOW;
  localparam int unsigned DrainMin = 8;
  localparam int unsigned DrainCycles = WM_DRAIN_CYCLES;

  fy_drain_trace trace;
  fy_axi_txn writes[$];  // writes of the measured streams
  time bucket_full_at;

  // GENERAL PORT LOAD
  int unsigned general_samples;
  int unsigned general_loaded[2];
  bit general_sampling;

  function new(fy_tb_env env);
    super.new(env);
  endfunction

  task setup_drain(string name);
    logic [31:0] value;
    setup_share();
    share_watch.row_count = 256;
    trace = new(env, share_watch);
    trace.run();
    program_rt_budget(bucket_full_at);
    env.reg_read(REG_WATERMARK, value);
    figure(name, $sformatf(
           "WATERMARK reads %08h (reset value %08h), URGENCY.THRESH %0d, QUEUE_WAIT %0d, ARUSER %0d, RT_LIMIT %0d, PAGE.RT_RESERVE %0d",
           value, WATERMARK_RESET, urgency_thresh, queue_wait, rt_deadline, rt_limit, rt_reserve));
  endtask

  // ADDRESSES
  static function logic [AXI_ADDR_W-1:0] place(logic [ROW_W-1:0] row, int bank, int column_high,
                                               int channel, int low);
    logic [AXI_ADDR_W-1:0] addr;
    addr = '0;
    addr[31:16] = row;
    addr[15:14] = 2'(bank);
    addr[13:9] = 5'(column_high);
    addr[8] = 1'(channel);
    addr[7:0] = 8'(low);
    return addr;
  endfunction

  // WRITE AND READ STREAMS
  // Bursts of beats kept at depth offered or outstanding. A sequential stream
  // walks rows first_row and up of the port from byte 0, a scattered one picks
  // row, bank and column at random. With channel 0 or 1, bursts of up to 8
  // beats stay in one 256-byte half on that channel. With bank at 0 to 3,
  // every burst uses that bank. Writes are recorded for the queue bounds.
  task burst_stream(int port, bit write, int unsigned first_row, int unsigned row_count, int beats,
                    int depth, bit scattered, int channel = -1, int bank = -1);
    fork
      begin
        int unsigned serial;
        longint unsigned offset;
        logic [ROW_W-1:0] row;
        logic [AXI_ADDR_W-1:0] addr;
        serial = 0;
        offset = 0;
        streams_running++;
        while (!stop_streams) begin
          while (env.master[port].pending() < depth && !stop_streams) begin
            fy_axi_txn txn;
            if (scattered) begin
              row = ROW_W'(share_watch.row_base[port] + first_row + $urandom % row_count);
              addr = place(row, bank >= 0 ? bank : int'($urandom % 4), int'($urandom % 32),
                           channel >= 0 ? channel : int'($urandom % 2), 0);
              if (channel < 0 && beats > 8) addr[8] = 1'b0;
              else addr[7:0] = 8'(32 * fy_urand_range(0, 8 - beats));
            end else begin
              row = ROW_W'(share_watch.row_base[port] + first_row +
                           (offset / 65536) % longint'(row_count));
              addr = {row, 16'(offset % 65536)};
              if (channel >= 0) addr[8] = 1'(channel);
              if (bank >= 0) addr[15:14] = 2'(bank);
              offset += (channel >= 0) ? 512 : longint'(beats * 32);
            end
            txn = new();
            txn.write = write;
            txn.id = AXI_ID_W'(serial % 16);
            txn.addr = addr;
            txn.len = AXI_LEN_W'(beats - 1);
            if (write) begin
              txn.fill_payload(0);
              writes.push_back(txn);
            end
            env.master[port].submit(txn);
            serial++;
          end
          @(negedge env.axi_vif[port].aclk);
        end
        streams_running--;
      end
    join_none
  endtask

  // Real-time reads paced by a copy of the budget condition of the real-time
  // latency limit. A read of n beats is offered once the copy holds n tokens,
  // and the tokens are taken at its AR handshake, so every run of ARs stays
  // within QOS_BURST - L tokens plus QOS_RATE per cycle. The copy runs two
  // beats and two per cent below the programmed budget to keep clear of
  // rounding in check_within_budget.
  task rt_paced(int max_beats);
    fork
      begin
        int unsigned serial;
        int beats;
        real capacity;
        real rate;
        real tokens;
        time last;
        fy_axi_txn txn;
        capacity = real'(RtBudgetBurst) - real'((max_beats > int'(rt_limit)) ? max_beats : rt_limit)
            - 2.0;
        rate = 0.98 * real'(RtBudgetRate) / 256.0;
        tokens = capacity;
        last = $time;
        serial = 0;
        streams_running++;
        while (!stop_streams) begin
          beats = fy_urand_range(1, max_beats);
          while (!stop_streams) begin
            tokens = tokens + rate * cycles_of($time - last);
            if (tokens > capacity) tokens = capacity;
            last = $time;
            if (tokens >= real'(beats)) break;
            @(negedge env.axi_vif[RtPort].aclk);
          end
          if (stop_streams) break;
          txn = share_rt_read(beats, AXI_ID_W'(serial % 4));
          env.master[RtPort].submit(txn);
          phase_reads.push_back(txn);
          serial++;
          wait (txn.addr_done);
          tokens = tokens + rate * cycles_of(txn.t_addr - last);
          if (tokens > capacity) tokens = capacity;
          tokens = tokens - real'(beats);
          last = txn.t_addr;
        end
        streams_running--;
      end
    join_none
  endtask

  task sample_general_load();
    general_samples = 0;
    foreach (general_loaded[port]) general_loaded[port] = 0;
    general_sampling = 1;
    fork
      while (general_sampling) begin
        general_samples++;
        for (int port = 0; port < 2; port++) begin
          if (env.master[port].pending() >= 8) general_loaded[port]++;
        end
        #200ns;
      end
    join_none
  endtask

  function void check_general_load(string name, bit [1:0] ports);
    for (int port = 0; port < 2; port++) begin
      if (ports[port] && real'(general_loaded[port]) < 0.9 * real'(general_samples)) begin
        fy_tb_log::error(name, $sformatf(
                         "port %0d loaded in only %0d of %0d samples", port,
                         general_loaded[port], general_samples));
      end
    end
  endfunction

  // QUEUED WRITES
  // Walks the B, W and WR events of channel ch up to to_t. Gives the peak of
  // the lower bound in [from_t, to_t), the share of that time with the lower
  // bound at WR_HIGH or above, and the longest time with a write queued and
  // no WR in the write areas. A write that has been free to issue for
  // URGENCY.QUEUE_WAIT cycles turns the channel to writes, so that time must
  // stay within QUEUE_WAIT plus the row and column timing of the write. The
  // longest time with the lower bound at WR_HIGH and no WR is given too, for
  // the report only, because the turn back to writes after a cut drain has
  // no bound of its own.
  function void queued_writes(int ch, time from_t, time to_t, output int lower_peak,
                              output int upper_peak, output real at_high,
                              output real longest_wait, output real longest_high_wait);
    longint events[$];
    longint key;
    time t;
    longint since;
    longint high_since;
    longint high_from;
    time high_sum;
    int lower;
    int upper;
    bit is_wr;
    int unsigned beats;
    foreach (writes[k]) begin
      beats = 0;
      for (int b = 0; b < writes[k].beats(); b++) begin
        if (int'(writes[k].beat_addr(b)[8]) != ch) continue;
        beats++;
        if (b < writes[k].t_beat.size()) begin
          events.push_back((longint'(writes[k].t_beat[b]) << 8) | longint'(8'h40));
        end
      end
      if (beats > 0 && writes[k].done) begin
        events.push_back((longint'(writes[k].t_done) << 8) | longint'(8'h80) | longint'(beats));
      end
    end
    foreach (trace.columns[ch][k]) begin
      if (trace.columns[ch][k].write && trace.write_area(trace.columns[ch][k].row)) begin
        events.push_back(longint'(trace.columns[ch][k].t) << 8);
      end
    end
    events.sort();
    lower = 0;
    upper = 0;
    lower_peak = 0;
    upper_peak = 0;
    high_sum = 0;
    high_from = -1;
    since = -1;
    high_since = -1;
    longest_wait = 0;
    longest_high_wait = 0;
    foreach (events[k]) begin
      key = events[k];
      t = time'(key >> 8);
      if (t >= to_t) break;
      if (since >= 0 && t >= from_t && cycles_of(t - time'(since)) > longest_wait) begin
        longest_wait = cycles_of(t - time'(since));
      end
      if (high_since >= 0 && t >= from_t && cycles_of(t - time'(high_since)) > longest_high_wait)
      begin
        longest_high_wait = cycles_of(t - time'(high_since));
      end
      is_wr = (key[7:6] == 2'b00);
      if (is_wr) begin
        lower--;
        upper--;
      end else if (key[7]) begin
        lower += int'(key[5:0]);
      end else begin
        upper++;
      end
      if (t >= from_t) begin
        if (lower > lower_peak) lower_peak = lower;
        if (upper > upper_peak) upper_peak = upper;
      end
      if (lower >= int'(WrHigh) && high_from < 0) high_from = longint'((t > from_t) ? t : from_t);
      if (lower < int'(WrHigh) && high_from >= 0) begin
        if (t > from_t) high_sum += t - time'(high_from);
        high_from = -1;
      end
      if (is_wr) since = (lower > 0) ? longint'(t) : -1;
      else if (lower > 0 && since < 0) since = longint'(t);
      if (is_wr || lower < int'(WrHigh)) high_since = (lower >= int'(WrHigh)) ? longint'(t) : -1;
      else if (high_since < 0) high_since = longint'(t);
    end
    if (high_from >= 0) high_sum += to_t - time'(high_from);
    if (since >= 0 && cycles_of(to_t - time'(since)) > longest_wait) begin
      longest_wait = cycles_of(to_t - time'(since));
    end
    at_high = real'(high_sum) / real'(to_t - from_t);
  endfunction

  // Reports the queue bounds and drains of both channels and checks that
  // writes kept issuing. With need_high set, the lower bound must have
  // reached WR_HIGH on every channel, or the stimulus missed its aim.
  function void check_writes(string name, time from_t, time to_t, bit need_high);
    int lower_peak;
    int upper_peak;
    real at_high;
    real longest_wait;
    real longest_high_wait;
    int unsigned runs;
    int unsigned longest;
    int unsigned total;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      queued_writes(ch, from_t, to_t, lower_peak, upper_peak, at_high, longest_wait,
                    longest_high_wait);
      trace.write_runs(ch, from_t, to_t, runs, longest, total);
      figure(name, $sformatf(
             "channel %0d: queued writes peak between %0d and %0d, lower bound at WR_HIGH %0d or above %0.3f of the time, longest wait for a WR with writes queued %0.0f cycles (limit %0d) and with the lower bound at WR_HIGH %0.0f cycles, %0d WRs in %0d runs between RDs, mean %0.1f, longest %0d",
             ch, lower_peak, upper_peak, WrHigh, at_high, longest_wait, queue_wait + 64,
             longest_high_wait, total, runs,
             runs == 0 ? 0.0 : real'(total) / real'(runs), longest));
      if (need_high && lower_peak < int'(WrHigh)) begin
        fy_tb_log::error(name, $sformatf(
                         "channel %0d: queued writes reached only %0d, below WR_HIGH %0d",
                         ch, lower_peak, WrHigh));
      end
      if (longest_wait > real'(queue_wait + 64)) begin
        fy_tb_log::error(name, $sformatf(
                         "channel %0d: writes queued for %0.0f cycles with no WR (URGENCY.QUEUE_WAIT %0d)",
                         ch, longest_wait, queue_wait));
      end
    end
  endfunction

  // Every write of the streams must reach the device once the ports are idle.
  task check_drained(string name);
    int unsigned beats;
    time started;
    beats = 0;
    foreach (writes[k]) beats += writes[k].beats();
    started = $time;
    while (trace.area_wr[0] + trace.area_wr[1] < beats && $time - started < 50us) #100ns;
    if (trace.area_wr[0] + trace.area_wr[1] != beats) begin
      fy_tb_log::error(name, $sformatf(
                       "%0d write beats of the streams, %0d WRs seen 50 us after the last B",
                       beats, trace.area_wr[0] + trace.area_wr[1]));
    end
  endtask

  function int unsigned count_done(fy_axi_txn reads[$]);
    int unsigned count;
    count = 0;
    foreach (reads[k]) if (reads[k].done) count++;
    return count;
  endfunction
endclass

// WRITE DRAINS BESIDE THE SHARE OF THE GENERAL PORTS
// Port 0 writes 512-byte bursts through its rows 0x20 and up, and port 1
// reads 512-byte bursts through its filled row, both over both channels,
// with weight 1 and STARVE_BOUND 256:
//   port 0: QOS_RATE 0x0060, 0.375 request per cycle,
//   port 1: QOS_RATE 0x0040, 0.25 request per cycle.
// The real-time port reads 1 to 16 beats over both channels at its budget
// of QOS_RATE 0x0080 and QOS_BURST 128, every read urgent. A port's share is
// its QOS_RATE / 256 in requests per cycle, and its admissions are the column
// commands on its rows on both channels. Each general port must reach 95% of
// its share in every 10,000-cycle window, and every real-time read must
// complete within 300 cycles.
class fy_test_rt_drain_share extends fy_test_drain_frame;
  longint warmup = 4000;
  int windows = 2;
  logic [15:0] rate[2] = '{16'h0060, 16'h0040};

  function new(fy_tb_env env);
    super.new(env);
    min_checked  = 5000;
    rt_max_beats = 16;
    rt_channel0  = 0;
  endfunction

  virtual task body();
    longint from_cycle;
    longint to_cycle;
    time from_time;
    time to_time;
    int unsigned count;
    int unsigned lowest;
    real expected;
    string text;
    setup_drain("rt-drain-share");
    program_qos(0, rate[0], 8'd1, 16'd256);
    program_qos(1, rate[1], 8'd1, 16'd256);
    phase_reads.delete();
    burst_stream(0, 1, 32, 224, 16, 48, 0);
    port_stream(1, 0, 16, 48, 0);
    rt_paced(rt_max_beats);
    wait_cycles(warmup);

    from_cycle = mon.cycle();
    from_time  = $time;
    sample_general_load();
    wait_cycles(Window * windows);
    general_sampling = 0;
    to_cycle = mon.cycle();
    to_time  = $time;
    end_streams();

    for (int port = 0; port < 2; port++) begin
      expected = real'(rate[port]) / 256.0 * real'(Window);
      lowest = '1;
      text = "";
      for (int w = 0; w < windows; w++) begin
        count = share_watch.count(port, -1, from_cycle + w * Window, from_cycle + (w + 1) * Window);
        text = {text, $sformatf(" %0d", count)};
        if (count < lowest) lowest = count;
      end
      figure("rt-drain-share", $sformatf(
             "port %0d (%s, QOS_RATE 0x%04h) admissions per %0d-cycle window, both channels:%s, lowest %0.4f of its share %0.0f (target %0.2f)",
             port, port == 0 ? "writes" : "reads", rate[port], Window, text,
             real'(lowest) / expected, expected, FloorFraction));
      expect_at_least("rt-drain-share", $sformatf("lowest window share of port %0d", port),
                      real'(lowest) / expected, FloorFraction);
    end
    figure("rt-drain-share", $sformatf(
           "requests per cycle, port 0 %0.3f, port 1 %0.3f, real-time port %0.3f (QOS_RATE 0x%04h), data-bus utilization channel 0 %0.3f, channel 1 %0.3f",
           per_cycle(0, -1, from_cycle, to_cycle), per_cycle(1, -1, from_cycle, to_cycle),
           per_cycle(RtPort, -1, from_cycle, to_cycle), RtBudgetRate,
           env.device[0].utilization(from_cycle, to_cycle),
           env.device[1].utilization(from_cycle, to_cycle)));
    check_general_load("rt-drain-share", 2'b11);
    check_writes("rt-drain-share", from_time, to_time, 0);
    check_within_budget("rt-drain-share", phase_reads, RtBudgetRate, RtBudgetBurst,
                        bucket_full_at);
    report_latency("rt-drain-share", phase_reads, 1);
    if (count_done(phase_reads) < 100) begin
      fy_tb_log::error("rt-drain-share", $sformatf(
                       "only %0d real-time reads completed", count_done(phase_reads)));
    end
  endtask
endclass

// URGENT READS AND QUEUED WRITES IN THE SAME BANKS
// Port 0 writes 8-beat bursts at random rows, banks and columns of its rows
// 0x20 and up, one channel per burst, so most WRs are row misses. Port 1
// reads 8-beat bursts at random places of its filled row, and the real-time
// port reads 1 to 16 beats at random places of its own row at its budget,
// every read urgent. All three meet in every bank in different rows. The
// queued writes must reach WR_HIGH on both channels, every real-time read
// must complete within 300 cycles, writes must keep issuing, and every write
// must reach the device.
class fy_test_drain_same_bank extends fy_test_drain_frame;
  longint warmup = 3000;
  longint window = 20000;

  function new(fy_tb_env env);
    super.new(env);
    min_checked  = 2000;
    rt_max_beats = 16;
    rt_channel0  = 0;
  endfunction

  virtual task body();
    time from_time;
    time to_time;
    setup_drain("drain-same-bank");
    phase_reads.delete();
    burst_stream(0, 1, 32, 224, 8, 32, 1);
    burst_stream(1, 0, 0, 1, 8, 32, 1);
    rt_paced(rt_max_beats);
    wait_cycles(warmup);
    from_time = $time;
    sample_general_load();
    wait_cycles(window);
    general_sampling = 0;
    to_time = $time;
    end_streams();

    check_general_load("drain-same-bank", 2'b11);
    check_writes("drain-same-bank", from_time, to_time, 1);
    check_drained("drain-same-bank");
    check_within_budget("drain-same-bank", phase_reads, RtBudgetRate, RtBudgetBurst,
                        bucket_full_at);
    report_latency("drain-same-bank", phase_reads, 1);
    if (count_done(phase_reads) < 100) begin
      fy_tb_log::error("drain-same-bank", $sformatf(
                       "only %0d real-time reads completed", count_done(phase_reads)));
    end
  endtask
endclass

// WRITES HELD AT THE HIGH WATERMARK
// Port 0 writes channel 0 and port 1 channel 1, each a sequential stream of
// 8-beat bursts through its rows 0x20 and up, with QOS_RATE 0x0200 so
// neither leaves its budget and each is admitted as fast as its channel
// takes writes. The queued writes then sit at WR_HIGH or above, and a drain
// that ran down to WR_LOW would never end. The real-time port reads 1 to 16
// beats over both channels at its budget, every read urgent. Every
// real-time read must complete within 300 cycles, and writes must keep
// issuing.
class fy_test_drain_turn extends fy_test_drain_frame;
  longint warmup = 3000;
  longint window = 20000;

  function new(fy_tb_env env);
    super.new(env);
    min_checked  = 500;
    rt_max_beats = 16;
    rt_channel0  = 0;
  endfunction

  virtual task body();
    time from_time;
    time to_time;
    setup_drain("drain-turn");
    for (int port = 0; port < 2; port++) begin
      set_port_reg(port, REG_QOS_RATE, 32'h0200);
      set_port_reg(port, REG_QOS_BURST, 32'd64);
    end
    phase_reads.delete();
    for (int port = 0; port < 2; port++) burst_stream(port, 1, 32, 224, 8, 32, 0, port);
    rt_paced(rt_max_beats);
    wait_cycles(warmup);
    from_time = $time;
    sample_general_load();
    wait_cycles(window);
    general_sampling = 0;
    to_time = $time;
    end_streams();

    check_general_load("drain-turn", 2'b11);
    check_writes("drain-turn", from_time, to_time, 1);
    check_drained("drain-turn");
    check_within_budget("drain-turn", phase_reads, RtBudgetRate, RtBudgetBurst, bucket_full_at);
    report_latency("drain-turn", phase_reads, 1);
    if (count_done(phase_reads) < 100) begin
      fy_tb_log::error("drain-turn", $sformatf(
                       "only %0d real-time reads completed", count_done(phase_reads)));
    end
  endtask
endclass

// DRAIN OF ROW MISSES TO ONE BANK
// Port 0 writes single beats to bank group 0, bank 0 of channel 0, each in
// another of its rows 0x20 and up, so every WR is a row miss of one bank and
// takes about tRCD + tWR + tRP cycles. The testbench keeps at most
// WR_HIGH + 1 writes queued (upper bound), so the oldest write never waits
// URGENCY.QUEUE_WAIT cycles, and the channel drains without pause. Once a WR
// has been seen within the last 40 cycles, the real-time port reads 1 to 8
// beats on channel 0, in the written bank in even cases and in another bank
// in odd ones, one read at a time. A read counts as arriving in a drain when
// the last column command before its AR handshake was a WR at most 40 cycles
// earlier, and half the reads must. DRAIN_CYCLES ends the drain well before
// DRAIN_MIN writes. For each read:
//   it completes within 300 cycles,
//   at most DRAIN_MIN + 1 WRs fall between its AR handshake and its first
//     RD (one WR may issue while the read crosses into the controller),
//   the last WR before its first RD comes at most DRAIN_CYCLES + 16 cycles
//     after its AR handshake, the 16 cycles covering that crossing.
class fy_test_drain_one_bank extends fy_test_drain_frame;
  localparam int unsigned CrossingCycles = 16;
  int cases = 40;
  int unsigned queue_target = WrHigh + 1;
  bit pacing;

  function new(fy_tb_env env);
    super.new(env);
    min_checked  = 40;
    rt_max_beats = 8;
    rt_channel0  = 1;
  endfunction

  // Writes offered on channel 0 and not yet seen as WR, which bounds those
  // queued.
  function int queued_upper();
    return writes.size() - int'(trace.area_wr[0]);
  endfunction

  task paced_writes();
    fork
      begin
        int unsigned serial;
        fy_axi_txn txn;
        serial = 0;
        streams_running++;
        while (pacing) begin
          if (queued_upper() < int'(queue_target) && env.master[0].pending() < 4) begin
            txn = new();
            txn.write = 1;
            txn.id = AXI_ID_W'(serial % 16);
            txn.addr = place(ROW_W'(share_watch.row_base[0] + 32 + serial % 224), 0,
                             int'($urandom % 32), 0, 32 * int'($urandom % 2));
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
    fy_axi_txn txn;
    logic [AXI_ADDR_W-1:0] addr;
    longint last;
    longint first_rd;
    longint last_wr;
    bit was_write;
    int lower_peak;
    int upper_peak;
    real at_high;
    real longest_wait;
    real longest_high_wait;
    real cycles;
    real worst;
    real sum;
    real wr_span;
    real worst_span;
    int unsigned in_turn;
    int unsigned worst_in_turn;
    int unsigned reached;
    int unsigned measured;
    time started;
    time from_time;
    time to_time;
    setup_drain("drain-one-bank");
    phase_reads.delete();
    pacing = 1;
    paced_writes();
    wait_cycles(3000);
    from_time = $time;

    worst = 0;
    sum = 0;
    worst_span = 0;
    worst_in_turn = 0;
    reached = 0;
    measured = 0;
    for (int k = 0; k < cases; k++) begin
      started = $time;
      do begin
        @(posedge env.clk_vif.cclk);
        last = trace.last_column(0, was_write);
      end while (!(was_write && last >= 0 && cycles_of($time - time'(last)) < 40.0) &&
                 $time - started < 20us);
      if (!was_write) begin
        fy_tb_log::error("drain-one-bank", $sformatf("case %0d: no WR on channel 0 for 20 us", k));
        continue;
      end
      wait_cycles(fy_urand_range(0, 20));

      txn = share_rt_read(fy_urand_range(1, rt_max_beats), AXI_ID_W'(k % 4));
      addr = txn.addr;
      if (k % 2 == 0) begin
        addr[15:14] = 2'b00;
        addr[7:0] = 8'h00;
      end else begin
        addr[15:14] = 2'(fy_urand_range(1, 3));
      end
      txn.addr = addr;
      env.master[RtPort].submit(txn);
      phase_reads.push_back(txn);
      env.master[RtPort].wait_done(txn);

      cycles = latency_cycles(txn);
      first_rd = trace.first_rt_rd(0, txn.t_addr);
      if (first_rd < 0) begin
        fy_tb_log::error("drain-one-bank", $sformatf("case %0d: no RD of the read seen", k));
        continue;
      end
      measured++;
      sum += cycles;
      if (cycles > worst) worst = cycles;
      in_turn = trace.wr_between(0, txn.t_addr, time'(first_rd));
      last_wr = trace.last_wr_before(0, time'(first_rd));
      wr_span = (last_wr >= longint'(txn.t_addr)) ? cycles_of(time'(last_wr) - txn.t_addr) : 0.0;
      last = trace.last_column_before(0, txn.t_addr, was_write);
      if (was_write && last >= 0 && cycles_of(txn.t_addr - time'(last)) < 40.0) reached++;
      if (in_turn > worst_in_turn) worst_in_turn = in_turn;
      if (wr_span > worst_span) worst_span = wr_span;
      if (in_turn > DrainMin + 1) begin
        fy_tb_log::error("drain-one-bank", $sformatf(
                         "case %0d: %0d WRs between the AR handshake and the first RD (DRAIN_MIN %0d)",
                         k, in_turn, DrainMin));
      end
      if (wr_span > real'(DrainCycles + CrossingCycles)) begin
        fy_tb_log::error("drain-one-bank", $sformatf(
                         "case %0d: last WR %0.0f cycles after the AR handshake, before the first RD (DRAIN_CYCLES %0d)",
                         k, wr_span, DrainCycles));
      end
      wait_cycles(fy_urand_range(100, 400));
    end
    to_time = $time;
    pacing = 0;
    end_streams();

    figure("drain-one-bank", $sformatf(
           "%0d reads measured, %0d with a WR as the last column command within 40 cycles before the AR handshake, worst %0d WRs between the AR handshake and the first RD (DRAIN_MIN %0d), last of them at most %0.0f cycles after the AR handshake (DRAIN_CYCLES %0d)",
           measured, reached, worst_in_turn, DrainMin, worst_span, DrainCycles));
    figure("drain-one-bank", $sformatf(
           "real-time read latency worst %0.1f, mean %0.1f cycles, limit %0.0f at the reset values, DRAIN_CYCLES %0d",
           worst, measured == 0 ? 0.0 : sum / real'(measured), LatencyLimit, DrainCycles));
    queued_writes(0, from_time, to_time, lower_peak, upper_peak, at_high, longest_wait,
                  longest_high_wait);
    figure("drain-one-bank", $sformatf(
           "channel 0: queued writes peak between %0d and %0d (target %0d), lower bound at WR_HIGH or above %0.3f of the time, longest wait for a WR with writes queued %0.0f cycles and with the lower bound at WR_HIGH %0.0f cycles",
           lower_peak, upper_peak, queue_target, at_high, longest_wait, longest_high_wait));
    if (lower_peak < int'(WrHigh)) begin
      fy_tb_log::error("drain-one-bank", $sformatf(
                       "queued writes reached only %0d, below WR_HIGH %0d", lower_peak, WrHigh));
    end
    if (longest_wait > real'(queue_wait + 64)) begin
      fy_tb_log::error("drain-one-bank", $sformatf(
                       "writes queued for %0.0f cycles with no WR (URGENCY.QUEUE_WAIT %0d)",
                       longest_wait, queue_wait));
    end
    if (reached < cases / 2) begin
      fy_tb_log::error("drain-one-bank", $sformatf(
                       "only %0d of %0d reads arrived during a drain", reached, cases));
    end
    check_drained("drain-one-bank");
    check_within_budget("drain-one-bank", phase_reads, RtBudgetRate, RtBudgetBurst,
                        bucket_full_at);
    report_latency("drain-one-bank", phase_reads, 1);
  endtask
endclass

// WATERMARK AND PAGE REFUSALS
// Every write that would leave WR_LOW >= WR_HIGH, WR_HIGH > 48 - RT_RESERVE,
// DRAIN_MIN of zero or above WR_HIGH - WR_LOW, DRAIN_CYCLES of zero, or on
// P3RT an RT_RESERVE below 16 must get PSLVERR and leave both registers as
// they were. Edge values must be taken. Byte-strobe writes are judged on the
// value they would leave. Each write is followed by a read of both
// registers against a shadow copy. The case table of each variant starts
// from its reset values, RT_RESERVE 0 on P4 and 16 on P3RT.
class fy_test_drain_regs extends fy_test_perf;
  localparam int QueueEntries = 48;

  logic [31:0] watermark_shadow;
  logic [31:0] page_shadow;
  int unsigned refused;
  int unsigned taken;
  int unsigned mismatched;  // cases answered otherwise than the rule gives

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 16;
  endfunction

  static function logic [31:0] watermark(int high, int low, int least, int cycles);
    return {8'(cycles), 2'b00, 6'(least), 2'b00, 6'(low), 2'b00, 6'(high)};
  endfunction

  static function logic [31:0] page(int reserve, int idle_close);
    return {18'h0, 6'(reserve), 8'(idle_close)};
  endfunction

  static function logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                     logic [3:0] strb);
    logic [31:0] value;
    value = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  // The rule as the test reads it, to cross-check the expected outcome of
  // each case.
  function bit legal(logic [31:0] wm, logic [31:0] pg);
    int high;
    int low;
    int least;
    int cycles;
    int reserve;
    high = int'(wm[5:0]);
    low = int'(wm[13:8]);
    least = int'(wm[21:16]);
    cycles = int'(wm[31:24]);
    reserve = int'(pg[13:8]);
    return low < high && high <= QueueEntries - reserve && least != 0 && least <= high - low &&
        cycles != 0 && reserve >= int'(env.rt_reserve_least);
  endfunction

  // A register found off its expected value is written back to it, so the
  // next case starts from the state the table was written for.
  task check_one(logic [11:0] addr, string reg_name, logic [31:0] expected, string why,
                 output bit wrong);
    logic [31:0] value;
    bit slverr;
    wrong = 0;
    env.reg_read(addr, value);
    if (value === expected) return;
    wrong = 1;
    fy_tb_log::error("drain-regs", $sformatf(
                     "%s: %s reads %08h, expected %08h", why, reg_name, value, expected));
    env.apb.write(addr, expected, slverr);
    env.reg_read(addr, value);
    if (value !== expected) begin
      fy_tb_log::error("drain-regs", $sformatf(
                       "%s: %s not restored to %08h, reads %08h", why, reg_name, expected, value));
      if (addr == REG_WATERMARK) watermark_shadow = value;
      else page_shadow = value;
    end
  endtask

  task check_both(string why, output bit wrong);
    bit wrong_wm;
    bit wrong_page;
    check_one(REG_WATERMARK, "WATERMARK", watermark_shadow, why, wrong_wm);
    check_one(REG_PAGE, "PAGE", page_shadow, why, wrong_page);
    wrong = wrong_wm || wrong_page;
  endtask

  task try_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, bit refuse, string why);
    logic [31:0] next_wm;
    logic [31:0] next_page;
    bit slverr;
    bit wrong;
    next_wm = watermark_shadow;
    next_page = page_shadow;
    if (addr == REG_WATERMARK) next_wm = merge(watermark_shadow, data, strb);
    else next_page = merge(page_shadow, data, strb);
    if (legal(next_wm, next_page) == refuse) begin
      fy_tb_log::error("drain-regs", $sformatf(
                       "%s: case table expects %s, the rule gives the opposite", why,
                       refuse ? "a refusal" : "acceptance"));
    end
    env.apb.write(addr, data, slverr, strb);
    if (slverr != refuse) begin
      fy_tb_log::error("drain-regs", $sformatf(
                       "%s: write %08h strobes %04b to %03h, PSLVERR %0b, expected %0b", why, data,
                       strb, addr, slverr, refuse));
    end
    if (refuse) refused++;
    else begin
      taken++;
      watermark_shadow = next_wm;
      page_shadow = next_page;
    end
    check_both(why, wrong);
    if (wrong || slverr != refuse) mismatched++;
  endtask

  task refuse_wm(logic [31:0] data, string why, logic [3:0] strb = 4'hF);
    try_write(REG_WATERMARK, data, strb, 1, why);
  endtask

  task accept_wm(logic [31:0] data, string why, logic [3:0] strb = 4'hF);
    try_write(REG_WATERMARK, data, strb, 0, why);
  endtask

  task refuse_page(logic [31:0] data, string why, logic [3:0] strb = 4'hF);
    try_write(REG_PAGE, data, strb, 1, why);
  endtask

  task accept_page(logic [31:0] data, string why, logic [3:0] strb = 4'hF);
    try_write(REG_PAGE, data, strb, 0, why);
  endtask

  task cases_p4();
    // Whole-register refusals, RT_RESERVE 0
    refuse_wm(watermark(32, 32, 8, 64), "WR_LOW equal to WR_HIGH");
    refuse_wm(watermark(8, 32, 1, 64), "WR_LOW above WR_HIGH");
    refuse_wm(watermark(49, 8, 8, 64), "WR_HIGH 49 above 48 - RT_RESERVE");
    refuse_wm(watermark(63, 8, 8, 64), "WR_HIGH 63");
    refuse_wm(watermark(32, 8, 0, 64), "DRAIN_MIN 0");
    refuse_wm(watermark(32, 8, 25, 64), "DRAIN_MIN one above WR_HIGH - WR_LOW");
    refuse_wm(watermark(32, 8, 63, 64), "DRAIN_MIN 63");
    refuse_wm(watermark(32, 8, 8, 0), "DRAIN_CYCLES 0");
    refuse_wm(32'h0, "all fields zero");

    // Edge values
    accept_wm(watermark(32, 31, 1, 64), "WR_LOW = WR_HIGH - 1 with DRAIN_MIN 1");
    accept_wm(watermark(32, 8, 24, 64), "DRAIN_MIN = WR_HIGH - WR_LOW");
    accept_wm(watermark(32, 8, 1, 1), "DRAIN_MIN 1 and DRAIN_CYCLES 1");
    accept_wm(watermark(1, 0, 1, 255), "WR_HIGH 1, WR_LOW 0, DRAIN_CYCLES 255");
    accept_wm(watermark(48, 8, 8, 64), "WR_HIGH 48 with RT_RESERVE 0");

    // RT_RESERVE against WR_HIGH
    refuse_page(page(1, 0), "RT_RESERVE 1 with WR_HIGH 48");
    refuse_page(page(8, 0), "RT_RESERVE 8 with WR_HIGH 48");
    accept_wm(watermark(40, 8, 8, 64), "WR_HIGH 40");
    accept_page(page(8, 16), "RT_RESERVE 8 with WR_HIGH 40");
    refuse_wm(watermark(41, 8, 8, 64), "WR_HIGH 41 with RT_RESERVE 8");
    refuse_page(page(9, 16), "RT_RESERVE 9 with WR_HIGH 40");
    refuse_page(page(63, 16), "RT_RESERVE 63 with WR_HIGH 40");
    accept_page(page(8, 200), "IDLE_CLOSE alone with RT_RESERVE 8");
    accept_wm(watermark(40, 39, 1, 64), "WR_HIGH = 48 - RT_RESERVE with WR_LOW 39");

    // Byte strobes on WATERMARK, from WR_HIGH 40, WR_LOW 8, DRAIN_MIN 8,
    // DRAIN_CYCLES 64
    accept_wm(watermark(40, 8, 8, 64), "back to WR_HIGH 40, WR_LOW 8");
    refuse_wm(watermark(41, 0, 0, 0), "byte 0: WR_HIGH 41", 4'b0001);
    refuse_wm(watermark(8, 0, 0, 0), "byte 0: WR_HIGH equal to WR_LOW", 4'b0001);
    refuse_wm(watermark(0, 40, 0, 0), "byte 1: WR_LOW equal to WR_HIGH", 4'b0010);
    refuse_wm(watermark(0, 0, 0, 0), "byte 2: DRAIN_MIN 0", 4'b0100);
    refuse_wm(watermark(0, 0, 33, 0), "byte 2: DRAIN_MIN 33", 4'b0100);
    refuse_wm(watermark(0, 0, 0, 0), "byte 3: DRAIN_CYCLES 0", 4'b1000);
    accept_wm(watermark(36, 8, 8, 0), "bytes 0 to 2, byte 3 zero but not selected", 4'b0111);
    accept_wm(watermark(39, 63, 63, 0), "byte 0: WR_HIGH 39, other bytes not selected", 4'b0001);
    accept_wm(watermark(0, 0, 0, 1), "byte 3: DRAIN_CYCLES 1", 4'b1000);
    accept_wm(watermark(0, 38, 1, 0), "bytes 1 and 2: WR_LOW 38, DRAIN_MIN 1", 4'b0110);
    refuse_wm(watermark(0, 0, 2, 0), "byte 2: DRAIN_MIN 2 above WR_HIGH - WR_LOW", 4'b0100);

    // Byte strobes on PAGE, WR_HIGH 39
    refuse_page(page(10, 0), "byte 1: RT_RESERVE 10 with WR_HIGH 39", 4'b0010);
    accept_page(page(63, 5), "byte 0: IDLE_CLOSE, RT_RESERVE byte not selected", 4'b0001);
    accept_page(page(9, 0), "byte 1: RT_RESERVE 9 with WR_HIGH 39", 4'b0010);

    // Reset values back
    accept_page(page(0, 0), "PAGE back to its reset value");
    accept_wm(WATERMARK_RESET, "WATERMARK back to its reset value");
  endtask

  task cases_p3rt();
    // Whole-register refusals, RT_RESERVE 16
    refuse_wm(watermark(24, 24, 8, 64), "WR_LOW equal to WR_HIGH");
    refuse_wm(watermark(8, 24, 1, 64), "WR_LOW above WR_HIGH");
    refuse_wm(watermark(33, 8, 8, 64), "WR_HIGH 33 above 48 - RT_RESERVE");
    refuse_wm(watermark(63, 8, 8, 64), "WR_HIGH 63");
    refuse_wm(watermark(24, 8, 0, 64), "DRAIN_MIN 0");
    refuse_wm(watermark(24, 8, 17, 64), "DRAIN_MIN one above WR_HIGH - WR_LOW");
    refuse_wm(watermark(24, 8, 63, 64), "DRAIN_MIN 63");
    refuse_wm(watermark(24, 8, 8, 0), "DRAIN_CYCLES 0");
    refuse_wm(32'h0, "all fields zero");

    // Edge values
    accept_wm(watermark(24, 23, 1, 64), "WR_LOW = WR_HIGH - 1 with DRAIN_MIN 1");
    accept_wm(watermark(24, 8, 16, 64), "DRAIN_MIN = WR_HIGH - WR_LOW");
    accept_wm(watermark(24, 8, 1, 1), "DRAIN_MIN 1 and DRAIN_CYCLES 1");
    accept_wm(watermark(1, 0, 1, 255), "WR_HIGH 1, WR_LOW 0, DRAIN_CYCLES 255");
    accept_wm(watermark(32, 8, 8, 64), "WR_HIGH 32 with RT_RESERVE 16");

    // RT_RESERVE below its floor and against WR_HIGH
    refuse_page(page(0, 0), "RT_RESERVE 0 below 16");
    refuse_page(page(1, 0), "RT_RESERVE 1 below 16");
    refuse_page(page(8, 0), "RT_RESERVE 8 below 16");
    refuse_page(page(15, 0), "RT_RESERVE 15 below 16");
    refuse_page(page(17, 0), "RT_RESERVE 17 with WR_HIGH 32");
    accept_wm(watermark(24, 8, 8, 64), "WR_HIGH 24");
    accept_page(page(24, 16), "RT_RESERVE 24 with WR_HIGH 24");
    refuse_wm(watermark(25, 8, 8, 64), "WR_HIGH 25 with RT_RESERVE 24");
    refuse_page(page(25, 16), "RT_RESERVE 25 with WR_HIGH 24");
    refuse_page(page(63, 16), "RT_RESERVE 63 with WR_HIGH 24");
    refuse_page(page(8, 16), "RT_RESERVE 8 with WR_HIGH 24, below 16");
    accept_page(page(24, 200), "IDLE_CLOSE alone with RT_RESERVE 24");
    accept_wm(watermark(24, 23, 1, 64), "WR_HIGH = 48 - RT_RESERVE with WR_LOW 23");

    // Byte strobes on WATERMARK, from WR_HIGH 24, WR_LOW 8, DRAIN_MIN 8,
    // DRAIN_CYCLES 64
    accept_wm(watermark(24, 8, 8, 64), "back to WR_HIGH 24, WR_LOW 8");
    refuse_wm(watermark(25, 0, 0, 0), "byte 0: WR_HIGH 25", 4'b0001);
    refuse_wm(watermark(8, 0, 0, 0), "byte 0: WR_HIGH equal to WR_LOW", 4'b0001);
    refuse_wm(watermark(0, 24, 0, 0), "byte 1: WR_LOW equal to WR_HIGH", 4'b0010);
    refuse_wm(watermark(0, 0, 0, 0), "byte 2: DRAIN_MIN 0", 4'b0100);
    refuse_wm(watermark(0, 0, 17, 0), "byte 2: DRAIN_MIN 17", 4'b0100);
    refuse_wm(watermark(0, 0, 0, 0), "byte 3: DRAIN_CYCLES 0", 4'b1000);
    accept_wm(watermark(20, 8, 8, 0), "bytes 0 to 2, byte 3 zero but not selected", 4'b0111);
    accept_wm(watermark(23, 63, 63, 0), "byte 0: WR_HIGH 23, other bytes not selected", 4'b0001);
    accept_wm(watermark(0, 0, 0, 1), "byte 3: DRAIN_CYCLES 1", 4'b1000);
    accept_wm(watermark(0, 22, 1, 0), "bytes 1 and 2: WR_LOW 22, DRAIN_MIN 1", 4'b0110);
    refuse_wm(watermark(0, 0, 2, 0), "byte 2: DRAIN_MIN 2 above WR_HIGH - WR_LOW", 4'b0100);

    // Byte strobes on PAGE, WR_HIGH 23
    refuse_page(page(26, 0), "byte 1: RT_RESERVE 26 with WR_HIGH 23", 4'b0010);
    accept_page(page(63, 5), "byte 0: IDLE_CLOSE, RT_RESERVE byte not selected", 4'b0001);
    accept_page(page(25, 0), "byte 1: RT_RESERVE 25 with WR_HIGH 23", 4'b0010);
    refuse_page(page(15, 0), "byte 1: RT_RESERVE 15 below 16", 4'b0010);
    accept_page(page(16, 0), "byte 1: RT_RESERVE 16", 4'b0010);

    // Reset values back
    accept_page(page(16, 0), "PAGE back to its reset value");
    accept_wm(WATERMARK_RESET, "WATERMARK back to its reset value");
  endtask

  virtual task body();
    fy_axi_txn txn;
    logic [AXI_ADDR_W-1:0] addr;
    bit wrong;
    env.bringup();
    refused = 0;
    taken = 0;
    mismatched = 0;
    watermark_shadow = WATERMARK_RESET;
    page_shadow = page(int'(env.rt_reserve_least), 0);
    check_both("reset values", wrong);
    if (TB_P3RT) cases_p3rt();
    else cases_p4();
    figure("drain-regs", $sformatf(
           "%0d writes the rule refuses and %0d it takes, %0d of them answered otherwise (PSLVERR or value read back)",
           refused, taken, mismatched));

    for (int k = 0; k < 16; k++) begin
      addr = block_addr(k % 2, k, 5);
      env.write_block(env.writer(k % env.num_ports), addr, fy_random_data(), AXI_ID_W'(k), 0);
    end
    env.wait_all_idle();
    for (int k = 0; k < 16; k++) begin
      addr = block_addr(k % 2, k, 5);
      env.read_block(k % env.num_ports, addr, txn, AXI_ID_W'(k), 0);
    end
  endtask
endclass

// DRAIN TEST SELECTION
function automatic fy_test fy_make_drain_test(string name, fy_tb_env env);
  fy_test_rt_drain_share rt_drain_share;
  fy_test_drain_same_bank drain_same_bank;
  fy_test_drain_turn drain_turn;
  fy_test_drain_one_bank drain_one_bank;
  fy_test_drain_regs drain_regs;
  case (name)
    "rt-drain-share": begin
      rt_drain_share = new(env);
      return rt_drain_share;
    end
    "drain-same-bank": begin
      drain_same_bank = new(env);
      return drain_same_bank;
    end
    "drain-turn": begin
      drain_turn = new(env);
      return drain_turn;
    end
    "drain-one-bank": begin
      drain_one_bank = new(env);
      return drain_one_bank;
    end
    "drain-regs": begin
      drain_regs = new(env);
      return drain_regs;
    end
    default: return fy_make_reset_edge_test(name, env);
  endcase
endfunction
