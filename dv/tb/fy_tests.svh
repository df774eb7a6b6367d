// Common frame of every top-level test.
class fy_test;
  fy_tb_env env;
  int unsigned min_checked = 1;  // data beats the test must have compared
  bit stop_traffic;  // ends random_traffic early

  function new(fy_tb_env env);
    this.env = env;
  endfunction

  virtual task body();
  endtask

  // Checks on the figures of the whole run, after the last response
  virtual function void check_end();
  endfunction

  task run();
    env.start();
    body();
    env.drain();
    check_end();
    if (env.sb.n_data_checked < longint'(min_checked)) begin
      fy_tb_log::error(
          "test", $sformatf(
          "only %0d read beats compared, expected at least %0d", env.sb.n_data_checked, min_checked
          ));
    end
    env.finish();
  endtask

  // Address of block n on a channel, spread over banks and bank groups.
  static function logic [AXI_ADDR_W-1:0] block_addr(int channel, int unsigned n,
                                                    int unsigned row = 1);
    logic [AXI_ADDR_W-1:0] addr;
    addr = '0;
    addr[8] = 1'(channel);
    addr[7:6] = 2'(n);
    addr[15:14] = 2'(n >> 2);
    addr[13:9] = 5'(n >> 4);
    addr[31:16] = 16'(row);
    return addr;
  endfunction

  task random_traffic(logic [AXI_ADDR_W-1:0] pages[$], int unsigned per_port, int read_pct,
                      int max_beats = 16);
    int unsigned submitted[MAX_PORTS];
    bit more;
    foreach (submitted[p]) submitted[p] = 0;
    do begin
      more = 0;
      for (int port = 0; port < env.num_ports; port++) begin
        while (submitted[port] < per_port && env.master[port].pending() < 40) begin
          fy_axi_txn txn;
          bit write;
          write = ($urandom % 100 >= read_pct) && !env.read_only[port];
          // One burst in ten drives strobes outside its lanes too, which
          // the port must mask.
          txn = fy_axi_txn::random_burst(
              port,
              write,
              pages[$urandom%pages.size()],
              4096,
              max_beats,
              ($urandom % 10 == 0) ? 2 : 1
          );
          env.master[port].submit(txn);
          submitted[port]++;
        end
        if (submitted[port] < per_port) more = 1;
      end
      #100ns;
    end while (more && !stop_traffic);
  endtask
endclass

// SMOKE
class fy_test_smoke extends fy_test;
  function new(fy_tb_env env);
    super.new(env);
    min_checked = 16;
  endfunction

  virtual task body();
    fy_axi_txn txn;
    logic [AXI_ADDR_W-1:0] addr;
    env.bringup();
    for (int port = 0; port < env.num_ports; port++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        addr = block_addr(ch, 4 * port + ch, 2);
        env.write_block(env.writer(port), addr, fy_random_data(), AXI_ID_W'(port));
        env.read_block(port, addr, txn, AXI_ID_W'(port));
        env.read_block((port + 1) % env.num_ports, addr, txn, 6'h3F);
      end
    end

    // Short bursts over both channels
    for (int port = 0; port < env.num_ports; port++) begin
      txn = new();
      txn.write = 1;
      txn.id = 6'(port);
      txn.addr = 32'h0003_0000 + 32'(port) * 32'h1000;
      txn.len = 15;
      txn.fill_payload(0);
      env.master[env.writer(port)].submit(txn);
      env.master[env.writer(port)].wait_done(txn);
      txn = new();
      txn.write = 0;
      txn.id = 6'(port + 8);
      txn.addr = 32'h0003_0000 + 32'(port) * 32'h1000;
      txn.len = 15;
      env.master[port].submit(txn);
    end
  endtask
endclass

// RANDOM TRAFFIC
class fy_test_random extends fy_test;
  int unsigned per_port = 1500;
  int unsigned drain_run;  // longest WR run of the drain phase while reads waited

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 1000;
    void'($value$plusargs("txns=%d", per_port));
  endfunction

  virtual task body();
    logic [AXI_ADDR_W-1:0] pages[$];

    // Pool of 32 pages over two rows, four banks and both column halves, shared
    // by every port so writes and reads meet on the same blocks.
    for (int row = 0; row < 2; row++) begin
      for (int bank = 0; bank < 4; bank++) begin
        for (int column = 0; column < 4; column++) begin
          pages.push_back({16'(row * 5 + 3), 2'(bank), 2'(column), 12'h000});
        end
      end
    end

    env.bringup();
    foreach (pages[k]) env.fill(pages[k], 4096);
    for (int port = 0; port < env.num_ports; port++) begin
      env.master[port].aw_gap_pct  = fy_urand_range(0, 60);
      env.master[port].w_gap_pct   = fy_urand_range(0, 60);
      env.master[port].ar_gap_pct  = fy_urand_range(0, 60);
      env.master[port].b_ready_pct = fy_urand_range(20, 100);
      env.master[port].r_ready_pct = fy_urand_range(20, 100);
    end

    // One port offers more than the limits, so the port must hold READY.
    env.master[env.num_ports-1].max_reads  = MAX_READS + 16;
    env.master[env.num_ports-1].max_writes = MAX_WRITES + 8;
    random_traffic(pages, per_port, 60);
    env.wait_all_idle();
    read_limit(pages);
    write_drain(pages);
  endtask

  // The other ports stream row-hit reads into channel 0, and port 0 then
  // writes WR_HIGH + 1 blocks of another bank of that channel. The reads
  // run out in fewer than QUEUE_WAIT cycles, so no write ages. Within a
  // drain only writes take column commands, so a drain shows as a run of
  // WR_HIGH - WR_LOW WRs with no RD between them while reads wait. A gap in
  // the reads can also let writes through, so fewer writes may pass without
  // a drain as well.
  task write_drain(logic [AXI_ADDR_W-1:0] pages[$]);
    int unsigned ready_pct[MAX_PORTS];
    int unsigned gap_pct[MAX_PORTS];
    longint unsigned behind_before;
    longint unsigned wr_before;
    fy_axi_txn txn;
    for (int port = 1; port < env.num_ports; port++) begin
      ready_pct[port] = env.master[port].r_ready_pct;
      gap_pct[port] = env.master[port].ar_gap_pct;
      env.master[port].r_ready_pct = 100;
      env.master[port].ar_gap_pct = 0;
    end
    behind_before = env.wr_behind_reads[0];
    wr_before = env.wr_issued[0];
    env.longest_run_since[0] = 0;

    // Pool pages of row 3, channel 0: bank (port - 1) for reads, bank 3 for writes
    for (int port = 1; port < env.num_ports; port++) begin
      for (int n = 0; n < 24; n++) begin
        txn = new();
        txn.write = 0;
        txn.id = AXI_ID_W'(n % 4);
        txn.addr = {16'd3, 2'(port - 1), 2'(n / 8), 3'(n % 8), 9'h000};
        txn.len = 7;
        env.master[port].submit(txn);
      end
    end
    #100ns;
    for (int n = 0; n <= int'(env.wr_high); n++) begin
      txn = new();
      txn.write = 1;
      txn.id = '0;
      txn.addr = {16'd3, 2'd3, 2'(n / 64), 3'(n / 8), 1'b0, 3'(n), 5'h00};
      txn.len = 0;
      txn.fill_payload(0);
      env.master[0].submit(txn);
    end
    env.wait_all_idle();

    drain_run = env.longest_run_since[0];
    fy_tb_log::info("random", $sformatf(
                    "drain phase: %0d of %0d WR on ch0 while a read waited, longest run %0d",
                    env.wr_behind_reads[0] - behind_before,
                    env.wr_issued[0] - wr_before,
                    drain_run
                    ));
    for (int port = 1; port < env.num_ports; port++) begin
      env.master[port].r_ready_pct = ready_pct[port];
      env.master[port].ar_gap_pct  = gap_pct[port];
    end
  endtask

  // Every port holds its R channel low while it offers eight single-beat
  // reads more than the limit, so it reaches the limit and must hold ARREADY.
  task read_limit(logic [AXI_ADDR_W-1:0] pages[$]);
    int unsigned r_ready_pct[MAX_PORTS];
    bit all_full;
    for (int port = 0; port < env.num_ports; port++) begin
      r_ready_pct[port] = env.master[port].r_ready_pct;
      env.master[port].r_ready_pct = 0;
      for (int n = 0; n < int'(env.max_reads) + 8; n++) begin
        fy_axi_txn txn;
        txn = new();
        txn.write = 0;
        txn.id = AXI_ID_W'(n % 4);
        txn.addr = pages[$urandom%pages.size()] + 32'(($urandom % 128) * BURST_BYTES);
        txn.len = 0;
        env.master[port].submit(txn);
      end
    end

    for (int step = 0; step < 50; step++) begin
      #100ns;
      all_full = 1;
      for (int port = 0; port < env.num_ports; port++) begin
        if (env.sb.reads_out[port] < int'(env.max_reads)) all_full = 0;
      end
      if (all_full) break;
    end
    #500ns;

    for (int port = 0; port < env.num_ports; port++) begin
      env.master[port].r_ready_pct = r_ready_pct[port];
    end
    env.wait_all_idle();
  endtask

  // At reduced sizes the last two phases must reach the read limit and a
  // drain.
  virtual function void check_end();
    if (!env.reduced_sizes) return;
    if (drain_run < env.wr_high - env.wr_low) begin
      fy_tb_log::error("random", $sformatf(
                       "drain phase: longest WR run behind reads %0d, expected at least WR_HIGH - WR_LOW = %0d",
                       drain_run,
                       env.wr_high - env.wr_low
                       ));
    end
    if (env.total_at_read_limit() == 0) begin
      fy_tb_log::error("random", $sformatf(
                       "no port reached its limit of %0d reads outstanding", env.max_reads));
    end
  endfunction
endclass

// REGIONS
class fy_test_regions extends fy_test;
  int unsigned mixed_reads;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 200;
  endfunction

  // Pages: 0x100 to 0x103 read and write, 0x140 to 0x143 read only with
  // 0x141 also writable through a second region, 0x150 to 0x153 write only,
  // 0x160 in a disabled region, 0x170 in no region.
  task program_regions(int port);
    env.write_region(port, 0, 1, 1, 1, 20'h00100, 20'h00103);
    env.write_region(port, 1, 1, 1, 0, 20'h00140, 20'h00143);
    env.write_region(port, 2, 1, 0, 1, 20'h00150, 20'h00153);
    env.write_region(port, 3, 0, 1, 1, 20'h00160, 20'h00160);
    env.write_region(port, 4, 1, 0, 1, 20'h00141, 20'h00141);
  endtask

  virtual task body();
    logic [AXI_ADDR_W-1:0] pages[$];
    logic [AXI_ADDR_W-1:0] toggle_page;
    fy_axi_txn txn;
    fy_axi_txn long_reads[$];
    bit stop_toggle;
    pages = '{
        32'h0010_0000,
        32'h0010_3000,
        32'h0014_0000,
        32'h0014_1000,
        32'h0014_3000,
        32'h0015_0000,
        32'h0015_2000,
        32'h0016_0000,
        32'h0017_0000
    };
    env.bringup();

    // Data everywhere while region 0 still covers every page
    foreach (pages[k]) env.fill(pages[k], 4096);
    env.fill(32'h0010_2000, 4096);
    for (int port = 0; port < env.num_ports; port++) program_regions(port);
    #(env.model.region_latency + 1us);

    // Static regions, every burst type
    random_traffic(pages, 150, 50);
    env.wait_all_idle();

    // Region changes during long bursts. Page 0x102 loses and regains read
    // and write permission every few hundred ns, so beats of one burst fall
    // on both sides of a change.
    toggle_page = 32'h0010_2000;
    for (int port = 0; port < env.num_ports; port++) begin
      env.write_region(port, 6, 1, 1, 1, 20'h00103, 20'h00103);
      env.write_region(port, 0, 1, 1, 1, 20'h00100, 20'h00101);
    end
    stop_toggle = 0;
    fork
      begin
        bit allow;
        allow = 0;
        while (!stop_toggle) begin
          for (int port = 0; port < env.num_ports; port++) begin
            env.write_region(port, 5, 1, allow, allow, 20'h00102, 20'h00102);
          end
          allow = !allow;
          #(fy_urand_range(200, 600) * 1ns);
        end
      end
    join_none
    for (int round = 0; round < 12; round++) begin
      for (int port = 0; port < env.num_ports; port++) begin
        txn = new();
        txn.write = (round % 3 == 2) && !env.read_only[port];
        txn.id = 6'(round);
        txn.addr = toggle_page;
        txn.len = 127;
        if (txn.write) txn.fill_payload(0);
        env.master[port].submit(txn);
        if (!txn.write) long_reads.push_back(txn);
      end
      #300ns;
    end
    env.wait_all_idle();
    stop_toggle = 1;
    #1us;

    mixed_reads = 0;
    foreach (long_reads[k]) begin
      bit any_ok;
      bit any_err;
      any_ok  = 0;
      any_err = 0;
      foreach (long_reads[k].rresp[b]) begin
        if (long_reads[k].rresp[b] == RESP_OKAY) any_ok = 1;
        else any_err = 1;
      end
      if (any_ok && any_err) mixed_reads++;
    end
    fy_tb_log::info(
        "regions", $sformatf(
        "%0d of %0d long reads changed outcome mid-burst", mixed_reads, long_reads.size()));
    if (mixed_reads == 0) fy_tb_log::error("regions", "no read burst saw a region fault mid-burst");
  endtask
endclass

// READ ERRORS
class fy_test_rderr extends fy_test;
  function new(fy_tb_env env);
    super.new(env);
    min_checked = 8;
  endfunction

  // One read of addr with the next RD of its channel failing once, or the
  // next two failing. Only single-beat reads get two failures, because with
  // more beats the second failing RD need not be the retry.
  task one_case(int port, logic [AXI_ADDR_W-1:0] addr, int failures, int unsigned beats);
    fy_axi_txn txn;
    int ch;
    int unsigned reads_before;
    int unsigned slverr_before;
    ch = int'(addr[8]);
    env.wait_all_idle();
    #200ns;
    reads_before  = env.device[ch].n_rd;
    slverr_before = env.sb.phy_slverr_seen;
    for (int k = 1; k <= failures; k++) env.phy[ch].inject_error(k);
    if (failures == 2) env.sb.phy_slverr_allowed++;
    txn = new();
    txn.write = 0;
    txn.id = 6'(port);
    txn.addr = addr;
    txn.len = AXI_LEN_W'(beats - 1);
    env.master[port].submit(txn);
    env.master[port].wait_done(txn);
    if (env.device[ch].n_rd - reads_before != beats + 1) begin
      fy_tb_log::error("rderr", $sformatf(
                       "%0d RD for %0d beats with %0d failures injected",
                       env.device[ch].n_rd - reads_before,
                       beats,
                       failures
                       ));
    end
    if (failures == 2 && env.sb.phy_slverr_seen - slverr_before != 1) begin
      fy_tb_log::error(
          "rderr", $sformatf(
          "double failure gave %0d SLVERR beats, expected 1", env.sb.phy_slverr_seen - slverr_before
          ));
    end
  endtask

  virtual task body();
    env.bringup();
    env.fill(32'h0020_0000, 4096);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int port = 0; port < env.num_ports; port++) begin
        one_case(port, 32'h0020_0000 + 32'(ch) * 32'h100 + 32'(port) * 32'h200, 1, 1);
        one_case(port, 32'h0020_0020 + 32'(ch) * 32'h100 + 32'(port) * 32'h200, 2, 1);
      end
      one_case(0, 32'h0020_0800 + 32'(ch) * 32'h100, 1, 8);
      one_case(1 % env.num_ports, 32'h0020_0C00 + 32'(ch) * 32'h100, 1, 8);
    end
  endtask
endclass

// HAZARDS
class fy_test_hazard extends fy_test;
  function new(fy_tb_env env);
    super.new(env);
    min_checked = 100;
  endfunction

  // W1(A), R2(A), W3(A) from three ports. R2 is offered a varying number of
  // cycles after the B of W1, so its admission meets W1 on its way to the
  // column command, and W3 follows R2 closely enough to take the queue
  // entry W1 leaves. R2 must see W1 or W3, never the older data.
  task reuse_pattern(int delay_cycles);
    fy_axi_txn w1;
    fy_axi_txn r2;
    fy_axi_txn w3;
    logic [AXI_ADDR_W-1:0] addr;
    addr = block_addr(delay_cycles % 2, delay_cycles, 7);
    env.write_block(0, addr, fy_random_data(), 1);
    env.write_block(0, addr, fy_random_data(), 1, 1);
    w1 = env.last_txn;
    repeat (delay_cycles) @(negedge env.axi_vif[1].aclk);
    r2 = new();
    r2.write = 0;
    r2.addr = addr;
    r2.len = 0;
    env.master[1].submit(r2);
    repeat (delay_cycles % 3) @(negedge env.axi_vif[2].aclk);
    w3 = new();
    w3.write = 1;
    w3.addr = addr;
    w3.len = 0;
    w3.wdata.push_back(fy_random_data());
    w3.wstrb.push_back('1);
    env.master[env.writer(2%env.num_ports)].submit(w3);
    env.wait_all_idle();
    if (r2.rdata.size() == 1 && r2.rdata[0] !== w1.wdata[0] && r2.rdata[0] !== w3.wdata[0]) begin
      fy_tb_log::error("hazard", $sformatf(
                       "read after W1 with delay %0d returned neither W1 nor W3", delay_cycles));
    end
  endtask

  // R1(A), R2(B), W3(A), W4(B) on one channel with the write queue near its
  // high watermark.
  task drain_pattern(int background);
    fy_axi_txn txn;
    logic [AXI_ADDR_W-1:0] a;
    logic [AXI_ADDR_W-1:0] b;
    a = block_addr(0, 3, 9);
    b = block_addr(0, 7, 10);
    env.write_block(0, a, fy_random_data(), 5);
    env.write_block(0, b, fy_random_data(), 6);
    for (int k = 0; k < background; k++) begin
      env.write_block(env.writer(k % env.num_ports), block_addr(0, 16 + k, 11 + k % 3),
                      fy_random_data(), 6'(k), 0);
    end
    env.read_block(0, a, txn, 1, 0);
    env.read_block(1, b, txn, 2, 0);
    env.write_block(env.writer(2 % env.num_ports), a, fy_random_data(), 3, 0);
    env.write_block(env.writer(3 % env.num_ports), b, fy_random_data(), 4, 0);
    env.wait_all_idle();
  endtask

  // Reads and writes that miss the open row of bank 1, with urgency and page
  // close short, so PRE, ACT and column commands for that bank crowd each
  // other and refresh.
  task one_bank_pressure();
    logic [AXI_ADDR_W-1:0] pages[$];
    for (int row = 0; row < 6; row++) pages.push_back({16'(40 + row), 2'd1, 2'd0, 12'h000});
    foreach (pages[k]) env.fill(pages[k], 4096);
    random_traffic(pages, 80, 60, 4);
    env.wait_all_idle();
  endtask

  virtual task body();
    int unsigned queue_wait;
    int unsigned idle_close;
    env.bringup();
    // +pressure_only skips to the last part, to narrow down a failure there.
    if (!$test$plusargs("pressure_only")) begin
      for (int delay = 0; delay < 24; delay++) reuse_pattern(delay);

      env.reg_write(REG_WATERMARK, {8'd64, 2'b0, 6'd2, 2'b0, 6'd2, 2'b0, 6'd4});
      for (int background = 0; background < 8; background++) drain_pattern(background);
      env.reg_write(REG_WATERMARK, {8'd64, 2'b0, 6'd8, 2'b0, 6'd8, 2'b0, 6'd32});
      for (int background = 28; background < 36; background++) drain_pattern(background);
    end

    // Short queue wait and page close, changed by +queue_wait and +idle_close
    if (!$value$plusargs("queue_wait=%d", queue_wait)) queue_wait = 16;
    if (!$value$plusargs("idle_close=%d", idle_close)) idle_close = 4;
    env.reg_write(REG_URGENCY, {16'(queue_wait), 8'h0, 8'd4});
    env.reg_write(REG_PAGE, {18'h0, 6'(env.rt_reserve_least), 8'(idle_close)});
    one_bank_pressure();
  endtask
endclass

// RESETS OF ONE DOMAIN
// Background traffic runs through every reset and stops after the last
// round, so each reset meets transactions in flight.
class fy_test_reset extends fy_test;
  logic [AXI_ADDR_W-1:0] pages[$];
  bit traffic_done;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 200;
  endfunction

  task setup();
    for (int bank = 0; bank < 4; bank++) begin
      for (int column = 0; column < 2; column++) begin
        pages.push_back({16'd21, 2'(bank), 2'(column), 12'h000});
      end
    end
    env.bringup();
    foreach (pages[k]) env.fill(pages[k], 4096);
  endtask

  task background();
    traffic_done = 0;
    stop_traffic = 0;
    fork
      begin
        random_traffic(pages, 1000000, 60, 8);
        traffic_done = 1;
      end
    join_none
  endtask

  task end_background();
    stop_traffic = 1;
    wait (traffic_done);
  endtask

  // A random point in time, not aligned to any clock.
  static task random_delay(int unsigned min_ns, int unsigned max_ns);
    #(fy_urand_range(min_ns * 1000, max_ns * 1000) * 1ps);
  endtask

  // Waits until port has a transaction in flight, so its reset is never
  // applied to an idle port.
  task wait_in_flight(int port);
    int unsigned cycles;
    cycles = 0;
    while (env.master[port].in_flight.size() == 0 && cycles < 10000) begin
      @(negedge env.axi_vif[port].aclk);
      cycles++;
    end
    if (env.master[port].in_flight.size() == 0) begin
      fy_tb_log::error("reset", $sformatf("port %0d has nothing in flight to reset", port));
    end
  endtask

  // Write and read offered on port from the first cycle the port may accept.
  task first_access(int port, logic [AXI_ADDR_W-1:0] write_addr, logic [AXI_ADDR_W-1:0] read_addr,
                    output fy_axi_txn write_txn, output fy_axi_txn read_txn);
    write_txn = null;
    if (!env.read_only[port]) begin
      env.write_block(port, write_addr, fy_random_data(), 6'h21, 0, 1);
      write_txn = env.last_txn;
    end
    env.read_block(port, read_addr, read_txn, 6'h22, 0, 1);
  endtask
endclass

class fy_test_reset_port extends fy_test_reset;
  function new(fy_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    fy_axi_txn write_txn;
    fy_axi_txn read_txn;
    fy_axi_txn check_txn;
    logic [AXI_ADDR_W-1:0] known;
    logic [AXI_DATA_W-1:0] known_data;
    setup();
    background();
    for (int round = 0; round < 2 * env.num_ports; round++) begin
      int port;
      port = round % env.num_ports;

      // A block outside the pool, with its B before the reset
      known = block_addr(round % 2, round, 30);
      known_data = fy_random_data();
      env.write_block(env.writer((port + 1) % env.num_ports), known, known_data, 6'h30);

      random_delay(500, 2000);
      wait_in_flight(port);
      random_delay(0, 3);
      fy_tb_log::info("reset-port", $sformatf(
                      "aresetn[%0d] low with %0d in flight", port, env.master[port].in_flight.size()
                      ));
      env.axi_vif[port].aresetn = 1'b0;
      random_delay(50, 600);
      env.axi_vif[port].aresetn = 1'b1;
      first_access(port, block_addr((round + 1) % 2, round, 31), known, write_txn, read_txn);
      env.master[port].wait_done(read_txn);
      if (write_txn != null) env.master[port].wait_done(write_txn);
      if (read_txn.rresp[0] != RESP_OKAY || read_txn.rdata[0] !== known_data) begin
        fy_tb_log::error("reset-port", $sformatf(
                         "first read after the reset of port %0d: resp %0d, data %s",
                         port,
                         read_txn.rresp[0],
                         read_txn.rdata[0] === known_data ? "as written" : "differs"
                         ));
      end
      if (write_txn != null && write_txn.bresp != RESP_OKAY) begin
        fy_tb_log::error("reset-port", $sformatf(
                         "first write after the reset of port %0d: BRESP %0d", port, write_txn.bresp
                         ));
      end
      env.read_block((port + 2) % env.num_ports, block_addr((round + 1) % 2, round, 31), check_txn,
                     6'h23);
    end
    end_background();
  endtask
endclass

class fy_test_reset_ctrl extends fy_test_reset;
  function new(fy_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    fy_axi_txn write_txn [MAX_PORTS];
    fy_axi_txn read_txn  [MAX_PORTS];
    fy_axi_txn check_txn;
    setup();
    background();
    for (int round = 0; round < 2; round++) begin
      random_delay(2000, 5000);
      if (env.sb.outstanding() == 0) fy_tb_log::error("reset-ctrl", "nothing in flight to reset");
      fy_tb_log::info("reset-ctrl", $sformatf("cresetn low with %0d in flight", env.sb.outstanding()
                      ));
      env.ctrl_reset_assert();
      random_delay(100, 800);
      env.rst_vif.cresetn = 1'b1;

      // Each port writes one block and reads it back, offered from the
      // first cycle after the release. READY must stay low until the
      // initialization ends, which the testbench checks on every edge.
      for (int port = 0; port < env.num_ports; port++) begin
        first_access(port, block_addr(port % 2, 40 + port, 32 + round), block_addr(
                     port % 2, 40 + port, 32 + round), write_txn[port], read_txn[port]);
      end
      for (int port = 0; port < env.num_ports; port++) begin
        env.master[port].wait_done(read_txn[port]);
        if (write_txn[port] != null) env.master[port].wait_done(write_txn[port]);
        if ((write_txn[port] != null && write_txn[port].bresp != RESP_OKAY) ||
            read_txn[port].rresp[0] != RESP_OKAY) begin
          fy_tb_log::error("reset-ctrl", $sformatf(
                           "first access of port %0d after the reset: BRESP %0d, RRESP %0d",
                           port,
                           write_txn[port] != null ? write_txn[port].bresp : RESP_OKAY,
                           read_txn[port].rresp[0]
                           ));
        end
        env.read_block(port, block_addr(port % 2, 40 + port, 32 + round), check_txn, 6'h23);
      end
    end
    end_background();

    // DRAM was lost, so the pool is written again and read back.
    foreach (pages[k]) env.fill(pages[k], 4096);
    random_traffic(pages, 100, 70, 8);
  endtask
endclass

class fy_test_reset_apb extends fy_test_reset;
  function new(fy_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    logic [31:0] value;
    int unsigned columns_start;
    int unsigned columns_end;
    time started;
    setup();
    background();
    for (int round = 0; round < 2; round++) begin
      random_delay(2000, 5000);
      env.reg_write(REG_WATERMARK, 32'h4008_0A18);
      env.reg_write(REG_PORT_BASE + 12'h004, 32'h0000_0030);
      fy_tb_log::info("reset-apb", "presetn low");
      env.apb_vif.presetn = 1'b0;
      for (int port = 0; port < env.num_ports; port++) env.model.reset_regions(port, $time);

      // Admission is closed, so the column commands stop once the queues are
      // empty, while refresh goes on for several refresh limits. Traffic must
      // still be waiting, or the check would prove nothing.
      #2us;
      columns_start = column_count();
      #23us;
      columns_end = column_count();
      if (!env.busy()) fy_tb_log::error("reset-apb", "no traffic waiting during the reset");
      if (columns_end != columns_start) begin
        fy_tb_log::error(
            "reset-apb", $sformatf(
            "%0d column commands from 2 us to 25 us after presetn fell", columns_end - columns_start
            ));
      end
      random_delay(0, 10);
      env.apb_vif.presetn = 1'b1;

      // First pclk cycle after the release
      env.reg_read(REG_CTRL, value);
      if (value !== CTRL_RESET_VALUE) begin
        fy_tb_log::error("reset-apb", $sformatf(
                         "CTRL after the reset is %08h, expected %08h", value, CTRL_RESET_VALUE));
      end
      env.reg_read(REG_WATERMARK, value);
      if (value !== WATERMARK_RESET) begin
        fy_tb_log::error("reset-apb", $sformatf("WATERMARK after the reset is %08h", value));
      end
      env.reg_read(REG_PORT_BASE + 12'h004, value);
      if (value !== 32'd64) begin
        fy_tb_log::error("reset-apb", $sformatf("QOS_BURST of port 0 after the reset is %08h", value
                         ));
      end

      // The controller stayed initialized, so the status shows it again once
      // it has crossed into pclk.
      started = $time;
      do
      env.reg_read(REG_STATUS, value);
      while ((value & STATUS_INIT_DONE) == 0 && $time - started < 5us);
      if ((value & STATUS_INIT_DONE) == 0) begin
        fy_tb_log::error("reset-apb", "STATUS.INIT_DONE clear 5 us after the reset");
      end
      env.set_ctrl(CTRL_REFRESH_EN | CTRL_INIT_EN | CTRL_ADMIT_EN);
    end
    end_background();
  endtask

  function int unsigned column_count();
    return env.device[0].n_rd + env.device[0].n_wr + env.device[1].n_rd + env.device[1].n_wr;
  endfunction
endclass

// TEST SELECTION
function automatic fy_test fy_make_test(string name, fy_tb_env env);
  fy_test_smoke smoke;
  fy_test_random random_test;
  fy_test_regions regions;
  fy_test_rderr rderr;
  fy_test_hazard hazard;
  fy_test_reset_port reset_port;
  fy_test_reset_ctrl reset_ctrl;
  fy_test_reset_apb reset_apb;
  case (name)
    "smoke": begin
      smoke = new(env);
      return smoke;
    end
    "random": begin
      random_test = new(env);
      return random_test;
    end
    "regions": begin
      regions = new(env);
      return regions;
    end
    "rderr": begin
      rderr = new(env);
      return rderr;
    end
    "hazard": begin
      hazard = new(env);
      return hazard;
    end
    "reset-port": begin
      reset_port = new(env);
      return reset_port;
    end
    "reset-ctrl": begin
      reset_ctrl = new(env);
      return reset_ctrl;
    end
    "reset-apb": begin
      reset_apb = new(env);
      return reset_apb;
    end
    default: return fy_make_perf_test(name, env);
  endcase
endfunction
