// Unit testbench for the asynchronous FIFO, the CDC handshake and the 1R1W RAM.
`timescale 1ps / 1ps

module tb_fy_common;

  // PARAMETERS
  localparam int unsigned FifoWidth = 32;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoLevelWidth = $clog2(FifoDepth) + 1;
  localparam int unsigned WordWidth = 40;
  localparam int unsigned RamDepth = 24;
  localparam int unsigned RamWidth = 16;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned ResetsPerPhase = 40;
  localparam int unsigned FifoPopsPerReset = 24;  // traffic that must follow every reset
  localparam int unsigned WordsPerReset = 4;
  localparam int unsigned StallPeriods = 400;  // periods of the slower clock without progress
  // One word per cycle of the slower clock, less 2% for jitter and the edges of the window
  localparam real MinStreamRate = 0.98;

  typedef enum int unsigned {
    TRAFFIC_RANDOM,
    TRAFFIC_FILL,
    TRAFFIC_DRAIN,
    TRAFFIC_STREAM
  } traffic_e;

  // CLOCKS
  // Every edge falls on an even picosecond and every reset event on an odd
  // one, so a reset never shares a time step with a clock edge.
  logic        clk_a = 1'b0;  // FIFO write side, handshake source, RAM
  logic        clk_b = 1'b0;  // FIFO read side, handshake destination
  int unsigned period_a = 3126;
  int unsigned period_b = 4400;
  int unsigned jitter_percent = 4;

  function automatic int unsigned half_period(input int unsigned period);
    int unsigned half;
    int unsigned spread;
    half   = period / 2;
    spread = half * jitter_percent / 100;
    half   = half - spread + $urandom_range(2 * spread);
    return half & ~32'd1;
  endfunction

  always begin
    #(half_period(period_a));
    clk_a = ~clk_a;
  end

  always begin
    #(half_period(period_b));
    clk_b = ~clk_b;
  end

  function automatic int unsigned slow_period();
    return (period_a > period_b) ? period_a : period_b;
  endfunction

  // RESETS
  logic sys_rst_a_n = 1'b1;  // system reset of each clock domain, asserted at 1 ps
  logic sys_rst_b_n = 1'b1;
  logic fifo_force_w_reset = 1'b0;  // one side alone, only for the rule check
  logic fifo_force_r_reset = 1'b0;
  logic fifo_wrst_n;
  logic fifo_rrst_n;
  logic src_rst_n;
  logic dst_rst_n;

  // The FIFO takes the combined reset of both domains.
  fy_reset_sync u_fifo_wrst_sync (
      .clk_i (clk_a),
      .rst_ni(sys_rst_a_n && sys_rst_b_n && !fifo_force_w_reset),
      .rst_no(fifo_wrst_n)
  );

  fy_reset_sync u_fifo_rrst_sync (
      .clk_i (clk_b),
      .rst_ni(sys_rst_a_n && sys_rst_b_n && !fifo_force_r_reset),
      .rst_no(fifo_rrst_n)
  );

  fy_reset_sync u_src_rst_sync (
      .clk_i (clk_a),
      .rst_ni(sys_rst_a_n),
      .rst_no(src_rst_n)
  );

  fy_reset_sync #(
      .STAGES(3)
  ) u_dst_rst_sync (
      .clk_i (clk_b),
      .rst_ni(sys_rst_b_n),
      .rst_no(dst_rst_n)
  );

  // DEVICES UNDER TEST
  logic                      fifo_w_valid = 1'b0;
  logic                      fifo_w_ready;
  logic [     FifoWidth-1:0] fifo_w_data = '0;
  logic [FifoLevelWidth-1:0] fifo_w_level;
  logic                      fifo_r_valid;
  logic                      fifo_r_ready = 1'b0;
  logic [     FifoWidth-1:0] fifo_r_data;

  fy_async_fifo #(
      .WIDTH(FifoWidth),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .wclk_i   (clk_a),
      .wrst_ni  (fifo_wrst_n),
      .w_valid_i(fifo_w_valid),
      .w_ready_o(fifo_w_ready),
      .w_data_i (fifo_w_data),
      .w_level_o(fifo_w_level),
      .rclk_i   (clk_b),
      .rrst_ni  (fifo_rrst_n),
      .r_valid_o(fifo_r_valid),
      .r_ready_i(fifo_r_ready),
      .r_data_o (fifo_r_data)
  );

  logic                 src_valid = 1'b0;
  logic                 src_ready;
  logic [WordWidth-1:0] src_data = '0;
  logic                 dst_valid;
  logic [WordWidth-1:0] dst_data;

  fy_cdc_handshake #(
      .WIDTH(WordWidth)
  ) u_handshake (
      .src_clk_i  (clk_a),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid),
      .src_ready_o(src_ready),
      .src_data_i (src_data),
      .dst_clk_i  (clk_b),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(dst_valid),
      .dst_data_o (dst_data)
  );

  logic                    ram_we = 1'b0;
  logic [RamAddrWidth-1:0] ram_waddr = '0;
  logic [    RamWidth-1:0] ram_wdata = '0;
  logic                    ram_re = 1'b0;
  logic [RamAddrWidth-1:0] ram_raddr = '0;
  logic [    RamWidth-1:0] ram_rdata;

  fy_ram_1r1w #(
      .DEPTH(RamDepth),
      .WIDTH(RamWidth)
  ) u_ram (
      .clk_i  (clk_a),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // A reset net that starts low has no edge, so flops in reset are cleared at
  // the first clock edge. The reset checks start after that edge.
  logic clk_a_started = 1'b0;
  logic clk_b_started = 1'b0;

  always @(posedge clk_a) clk_a_started <= 1'b1;
  always @(posedge clk_b) clk_b_started <= 1'b1;

  // SHARED STATE
  traffic_e    traffic = TRAFFIC_RANDOM;
  int unsigned valid_percent = 60;
  int unsigned ready_percent = 60;

  task automatic fail(input string message);
    $display("TEST FAILED at %0t ps: %s", $time, message);
    $fatal(1, message);
  endtask

  function automatic logic chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // FIFO WRITE SIDE
  logic        [FifoWidth-1:0] fifo_expected                                            [$];
  int unsigned                 fifo_write_seq = 0;
  int unsigned                 fifo_pushes = 0;
  int unsigned                 fifo_pops = 0;
  int unsigned                 fifo_flushed = 0;  // words dropped by the combined reset
  int unsigned                 fifo_resets = 0;

  always @(posedge clk_a) begin
    if (clk_a_started && !fifo_wrst_n && fifo_w_ready) begin
      fail("FIFO write side ready while in reset");
    end
    if (fifo_wrst_n && (fifo_w_level > FifoLevelWidth'(FifoDepth))) begin
      fail($sformatf("FIFO level %0d above depth", fifo_w_level));
    end
    if (fifo_wrst_n && (int'(fifo_w_level) < fifo_expected.size())) begin
      fail($sformatf("FIFO level %0d below occupancy %0d", fifo_w_level, fifo_expected.size()));
    end

    if (fifo_wrst_n && fifo_w_valid && fifo_w_ready) begin
      fifo_expected.push_back(fifo_w_data);
      fifo_pushes++;
    end

    // Held until accepted, and offered through every reset so that an access
    // is pending in the first cycle after it.
    if (!fifo_w_valid || fifo_w_ready) begin
      case (traffic)
        TRAFFIC_FILL, TRAFFIC_STREAM: fifo_w_valid <= 1'b1;
        TRAFFIC_DRAIN: fifo_w_valid <= 1'b0;
        default: fifo_w_valid <= !fifo_wrst_n || chance(valid_percent);
      endcase
      fifo_w_data <= {8'($urandom), 24'(fifo_write_seq)};
      fifo_write_seq++;
    end
  end

  always @(negedge fifo_wrst_n) begin
    fifo_flushed += fifo_expected.size();
    fifo_expected.delete();
    fifo_resets++;
  end

  // FIFO READ SIDE
  always @(posedge clk_b) begin
    if (clk_b_started && !fifo_rrst_n && fifo_r_valid) begin
      fail("FIFO read side valid while in reset");
    end
    if (fifo_rrst_n && fifo_r_valid && fifo_r_ready) begin
      if (fifo_expected.size() == 0) begin
        fail($sformatf("FIFO delivered %h with nothing written", fifo_r_data));
      end else if (fifo_r_data != fifo_expected[0]) begin
        fail($sformatf("FIFO delivered %h, expected %h", fifo_r_data, fifo_expected[0]));
      end else begin
        void'(fifo_expected.pop_front());
        fifo_pops++;
      end
    end

    case (traffic)
      TRAFFIC_FILL: fifo_r_ready <= 1'b0;
      TRAFFIC_DRAIN, TRAFFIC_STREAM: fifo_r_ready <= 1'b1;
      default: fifo_r_ready <= !fifo_rrst_n || chance(ready_percent);
    endcase
  end

  // HANDSHAKE SOURCE
  // Every word carries its sequence number in the low 32 bits.
  int unsigned                 word_seq = 0;
  int unsigned                 words_accepted = 0;
  logic        [WordWidth-1:0] last_accepted = '0;
  logic                        word_pending = 1'b0;  // accepted and not yet delivered
  logic                        src_reset_since_accept = 1'b0;
  logic                        dst_reset_since_accept = 1'b0;
  int unsigned                 words_lost_source = 0;
  int unsigned                 words_lost_destination = 0;
  int unsigned                 src_resets = 0;
  int unsigned                 src_resets_in_flight = 0;
  time                         src_progress_time = 0;

  // The echo of a destination reset reaches the source through its two
  // synchronizer stages, so the source may still accept at the first two
  // source edges after the reset begins, and must not from the third on.
  localparam int unsigned EchoEdges = 2;
  int unsigned dst_reset_age = 0;  // source edges since a destination reset began

  // A word may be dropped by a reset of either side that began after its
  // acceptance, or by a destination reset whose echo was still on its way.
  function automatic logic may_be_lost();
    return src_reset_since_accept || dst_reset_since_accept;
  endfunction

  always @(posedge clk_a) begin
    if (clk_a_started && !src_rst_n && src_ready) begin
      fail("handshake source ready while in reset");
    end
    dst_reset_age++;
    if (!dst_rst_n && dst_reset_age > EchoEdges && src_ready) begin
      fail("handshake source ready while the destination is in reset");
    end

    if (src_rst_n && src_valid && src_ready) begin
      if (word_pending) begin
        if (!may_be_lost()) begin
          fail($sformatf("word %h lost without a reset", last_accepted));
        end
        if (src_reset_since_accept) begin
          words_lost_source++;
        end else begin
          words_lost_destination++;
        end
      end
      last_accepted = src_data;
      word_pending = 1'b1;
      src_reset_since_accept = 1'b0;
      dst_reset_since_accept = dst_reset_age <= EchoEdges;
      words_accepted++;
      src_progress_time = $time;
    end

    if (!src_valid || src_ready || !src_rst_n || !dst_rst_n) begin
      src_progress_time = $time;
    end else if ($time - src_progress_time > time'(StallPeriods * slow_period())) begin
      fail("handshake source stalled");
    end

    if (!src_valid || src_ready) begin
      case (traffic)
        TRAFFIC_STREAM: src_valid <= 1'b1;
        // Offered through a source reset, and late in a destination reset
        default: begin
          if (!src_rst_n) begin
            src_valid <= 1'b1;
          end else if (!dst_rst_n) begin
            src_valid <= dst_reset_age > EchoEdges;
          end else begin
            src_valid <= chance(valid_percent);
          end
        end
      endcase
      src_data <= {8'($urandom), word_seq};
      word_seq++;
    end
  end

  always @(negedge src_rst_n) begin
    src_resets++;
    if (word_pending) begin
      src_resets_in_flight++;
    end
    src_reset_since_accept = 1'b1;
  end

  // HANDSHAKE DESTINATION
  int unsigned                 words_delivered = 0;
  int unsigned                 words_redelivered = 0;  // again after a destination reset
  int unsigned                 words_after_src_reset = 0;  // request cut short, still captured
  int unsigned                 dst_epoch = 0;
  int unsigned                 last_delivered_epoch = 0;
  logic                        delivered_any = 1'b0;
  logic        [WordWidth-1:0] last_delivered = '0;
  logic        [WordWidth-1:0] held_data = '0;
  int unsigned                 dst_resets = 0;
  int unsigned                 dst_resets_in_flight = 0;

  always @(posedge clk_b) begin
    if (clk_b_started && !dst_rst_n && dst_valid) begin
      fail("handshake destination valid while in reset");
    end
    if (dst_rst_n && !dst_valid && dst_data != held_data) begin
      fail("handshake destination data changed without valid");
    end
    held_data = dst_data;

    if (dst_rst_n && dst_valid) begin
      if (dst_data != last_accepted) begin
        fail($sformatf("delivered %h, last accepted %h", dst_data, last_accepted));
      end
      if (delivered_any && dst_data == last_delivered) begin
        if (last_delivered_epoch == dst_epoch) begin
          fail($sformatf("word %h delivered twice", dst_data));
        end
        words_redelivered++;
      end
      if (src_reset_since_accept) begin
        words_after_src_reset++;
      end
      delivered_any = 1'b1;
      last_delivered = dst_data;
      last_delivered_epoch = dst_epoch;
      word_pending = 1'b0;
      words_delivered++;
    end
  end

  always @(negedge dst_rst_n) begin
    dst_reset_age = 0;
    dst_reset_since_accept = 1'b1;
    dst_resets++;
    dst_epoch++;
    if (word_pending) begin
      dst_resets_in_flight++;
    end
  end

  // RAM
  logic        [RamWidth-1:0] ram_model                 [RamDepth];
  logic        [RamDepth-1:0] ram_written = '0;
  logic        [RamWidth-1:0] ram_expected = '0;
  logic                       ram_expected_known = 1'b0;
  int unsigned                ram_reads = 0;
  int unsigned                ram_collisions = 0;
  int unsigned                ram_holds = 0;

  always @(posedge clk_a) begin
    logic [RamAddrWidth-1:0] next_waddr;
    if (ram_expected_known && ram_rdata != ram_expected) begin
      fail($sformatf("RAM read %h, expected %h", ram_rdata, ram_expected));
    end

    if (ram_re) begin
      if (ram_we && ram_waddr == ram_raddr) begin
        ram_expected = ram_wdata;
        ram_expected_known = 1'b1;
        ram_collisions++;
      end else begin
        ram_expected = ram_model[ram_raddr];
        ram_expected_known = ram_written[ram_raddr];
      end
      ram_reads++;
    end else if (ram_expected_known) begin
      ram_holds++;
    end
    if (ram_we) begin
      ram_model[ram_waddr]   = ram_wdata;
      ram_written[ram_waddr] = 1'b1;
    end

    next_waddr = RamAddrWidth'($urandom_range(RamDepth - 1));
    ram_we    <= chance(50);
    ram_re    <= chance(50);
    ram_waddr <= next_waddr;
    ram_wdata <= RamWidth'($urandom);
    ram_raddr <= chance(30) ? next_waddr : RamAddrWidth'($urandom_range(RamDepth - 1));
  end

  // SEQUENCE
  task automatic wait_time(input int unsigned picoseconds);
    #(picoseconds);
  endtask

  // Waits for traffic on both devices, and fails if it does not come.
  task automatic expect_progress(input int unsigned fifo_count, input int unsigned word_count);
    int unsigned fifo_target;
    int unsigned word_target;
    int unsigned periods;
    time         limit;
    fifo_target = fifo_pops + fifo_count;
    word_target = words_delivered + word_count;
    periods = StallPeriods * (fifo_count + 4 * word_count);
    limit = $time + 64'(periods) * 64'(slow_period());
    while (fifo_pops < fifo_target || words_delivered < word_target) begin
      @(posedge clk_a);
      if ($time > limit) begin
        fail($sformatf(
             "no progress: FIFO %0d of %0d, words %0d of %0d",
             fifo_pops,
             fifo_target,
             words_delivered,
             word_target
             ));
      end
    end
  endtask

  // Asserts a reset at an odd time up to 32 cycles of the slower clock after
  // progress was seen, so that it lands anywhere in a handshake, and holds it
  // from a fraction of a cycle up to 16 cycles.
  task automatic pulse_reset(input logic reset_a, input logic reset_b);
    int unsigned hold;
    @(posedge clk_a);
    wait_time(2 * $urandom_range(slow_period() * 16) + 1);
    hold = 2 +
        2 * (chance(30) ? $urandom_range(slow_period() / 4) : $urandom_range(slow_period() * 8));
    if (reset_a) sys_rst_a_n = 1'b0;
    if (reset_b) sys_rst_b_n = 1'b0;
    wait_time(hold);
    sys_rst_a_n = 1'b1;
    sys_rst_b_n = 1'b1;
  endtask

  // A short destination reset just after a delivery, while the source may
  // still hold its request, makes the destination capture the word again.
  task automatic pulse_reset_after_delivery();
    do @(posedge clk_b); while (!dst_valid);
    wait_time(2 * $urandom_range(period_b) + 1);
    sys_rst_b_n = 1'b0;
    wait_time(2 + 2 * $urandom_range(period_b));
    sys_rst_b_n = 1'b1;
  endtask

  task automatic check_fill_and_drain();
    traffic = TRAFFIC_FILL;
    wait_time(60 * slow_period());
    if (fifo_expected.size() != FifoDepth || fifo_w_level != FifoLevelWidth'(FifoDepth) ||
        fifo_w_ready) begin
      fail($sformatf(
           "FIFO fill: %0d entries, level %0d, ready %0b",
           fifo_expected.size(),
           fifo_w_level,
           fifo_w_ready
           ));
    end
    traffic = TRAFFIC_DRAIN;
    wait_time(60 * slow_period());
    if (fifo_expected.size() != 0 || fifo_w_level != 0 || fifo_r_valid) begin
      fail($sformatf(
           "FIFO drain: %0d entries, level %0d, valid %0b",
           fifo_expected.size(),
           fifo_w_level,
           fifo_r_valid
           ));
    end
    traffic = TRAFFIC_RANDOM;
  endtask

  // Counts words per cycle of the slower clock with both sides always willing.
  task automatic measure_stream(output real rate);
    int unsigned start_pops;
    int unsigned periods;
    traffic = TRAFFIC_STREAM;
    wait_time(40 * slow_period());
    start_pops = fifo_pops;
    periods = 400;
    wait_time(periods * slow_period());
    rate = real'(fifo_pops - start_pops) / real'(periods);
    traffic = TRAFFIC_RANDOM;
  endtask

  task automatic run_phase(input int unsigned new_period_a, input int unsigned new_period_b,
                           input int unsigned new_valid_percent,
                           input int unsigned new_ready_percent);
    real         rate;
    int unsigned kind;
    period_a = new_period_a;
    period_b = new_period_b;
    valid_percent = new_valid_percent;
    ready_percent = new_ready_percent;
    $display("phase: clk_a %0d ps, clk_b %0d ps, valid %0d%%, ready %0d%%", period_a, period_b,
             valid_percent, ready_percent);

    for (int unsigned i = 0; i < ResetsPerPhase; i++) begin
      expect_progress(FifoPopsPerReset, WordsPerReset);
      kind = $urandom_range(4);
      case (kind)
        0, 1: pulse_reset(1'b1, 1'b0);
        2: pulse_reset(1'b0, 1'b1);
        3: pulse_reset_after_delivery();
        default: pulse_reset(1'b1, 1'b1);
      endcase
    end
    expect_progress(FifoPopsPerReset, WordsPerReset);

    check_fill_and_drain();
    measure_stream(rate);
    $display("  FIFO stream: %0.3f words per cycle of the slower clock", rate);
    if (rate < MinStreamRate) begin
      fail($sformatf("FIFO stream rate %0.3f below %0.2f", rate, MinStreamRate));
    end
    expect_progress(FifoPopsPerReset, WordsPerReset);
  endtask

  // Destination resets alone, each just after a delivery, with a source much
  // slower than the destination. The source can see such a reset only
  // through the link, and the handshake must not lose step after it.
  task automatic run_recapture_phase(input int unsigned new_period_a,
                                     input int unsigned new_period_b, input int unsigned resets);
    period_a = new_period_a;
    period_b = new_period_b;
    valid_percent = 90;
    $display("phase: clk_a %0d ps, clk_b %0d ps, destination resets after deliveries", period_a,
             period_b);
    for (int unsigned i = 0; i < resets; i++) begin
      expect_progress(0, 2);
      pulse_reset_after_delivery();
    end
    expect_progress(FifoPopsPerReset, WordsPerReset);
  endtask

  // Resets one FIFO side alone to show that the rule check fires. The run is
  // expected to stop on the assertion.
  task automatic reset_fifo_side_alone(input string side);
    expect_progress(FifoPopsPerReset, WordsPerReset);
    @(posedge clk_a);
    wait_time(1);
    if (side == "w") fifo_force_w_reset = 1'b1;
    else fifo_force_r_reset = 1'b1;
    wait_time(20 * slow_period());
    fail($sformatf("reset of FIFO side %s alone was not flagged", side));
  endtask

  initial begin
    string side;
    wait_time(1);
    sys_rst_a_n = 1'b0;
    sys_rst_b_n = 1'b0;
    wait_time(5 * slow_period());
    sys_rst_a_n = 1'b1;
    sys_rst_b_n = 1'b1;

    if ($value$plusargs("fifo_reset_alone=%s", side)) begin
      reset_fifo_side_alone(side);
    end

    run_phase(3126, 4400, 60, 60);
    run_phase(6250, 3126, 80, 40);
    run_phase(3126, 22000, 50, 90);  // destination much slower
    run_phase(25000, 3126, 90, 50);  // source much slower
    run_phase(3126, 3300, 100, 100);
    run_recapture_phase(25000, 3126, 200);
    run_recapture_phase(9000, 3126, 200);

    // Final drain: the last accepted word must arrive.
    traffic = TRAFFIC_DRAIN;
    valid_percent = 0;
    wait_time(200 * slow_period());
    if (word_pending && !may_be_lost()) begin
      fail($sformatf("word %h never delivered", last_accepted));
    end

    $display("FIFO: %0d pushed, %0d popped, %0d dropped by %0d combined resets", fifo_pushes,
             fifo_pops, fifo_flushed, fifo_resets);
    $display("handshake: %0d accepted, %0d delivered, %0d delivered again", words_accepted,
             words_delivered, words_redelivered);
    $display("handshake: source reset %0d lost, %0d delivered; destination reset %0d lost",
             words_lost_source, words_after_src_reset, words_lost_destination);
    $display("handshake resets: source %0d (%0d in flight), destination %0d (%0d in flight)",
             src_resets, src_resets_in_flight, dst_resets, dst_resets_in_flight);
    $display("RAM: %0d reads, %0d collisions, %0d held cycles", ram_reads, ram_collisions,
             ram_holds);

    // Coverage of the cases the test is for
    if (src_resets_in_flight == 0 || dst_resets_in_flight == 0) begin
      fail("no reset hit a word in flight");
    end
    if (fifo_flushed == 0) begin
      fail("no combined reset dropped FIFO words");
    end
    if (words_after_src_reset == 0 || words_redelivered == 0) begin
      fail("no word captured after a source reset or again after a destination reset");
    end
    if (ram_collisions == 0 || ram_holds == 0) begin
      fail("RAM collisions or holds not exercised");
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
