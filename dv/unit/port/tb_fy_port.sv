// Unit testbench for the AXI port against a behavioural model of the controller side.
`timescale 1ps / 1ps

module tb_fy_port;
  import fy_pkg::*;

  // PARAMETERS
`ifdef TB_READ_ONLY
  localparam bit ReadOnly = 1'b1;
  localparam bit UseAruser = 1'b1;
`else
  localparam bit ReadOnly = 1'b0;
  localparam bit UseAruser = 1'b0;
`endif
  localparam int unsigned PortId = 1;
`ifdef TB_SMALL
  // The reduced sizes of the fy_port layout
  localparam bit SmallSizes = 1'b1;
  localparam int unsigned ReadLimit = 16;
  localparam int unsigned BankSlots = 16;
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned DataDepth = 2;
  localparam int unsigned ReadDepth = 4;
`else
  localparam bit SmallSizes = 1'b0;
  localparam int unsigned ReadLimit = MAX_READS;
  localparam int unsigned BankSlots = ROB_BANK_SLOTS;
  localparam int unsigned CmdDepth = fy_port_pkg::CMD_FIFO_DEPTH;
  localparam int unsigned DataDepth = fy_port_pkg::DATA_FIFO_DEPTH;
  localparam int unsigned ReadDepth = fy_port_pkg::READ_FIFO_DEPTH;
`endif
  localparam int unsigned AclkPeriod = 3126;
  localparam int unsigned StallCycles = 20000;  // aclk cycles without a handshake while work waits
`ifdef TB_METASTABILITY
  localparam int unsigned NoticeSlip = 1;  // the reset notice may resolve one aclk cycle late
`else
  localparam int unsigned NoticeSlip = 0;
`endif
  localparam int unsigned DownCycles = 3 + NoticeSlip;  // aclk cycles after which a down controller accepts nothing
  localparam int unsigned PhaseTransactions = 300;
  localparam int unsigned ResetRounds = 6;
  localparam int unsigned ResetPhases = 16;  // reset events spread over one cclk period

  // CLOCKS
  // Clock edges fall on even picoseconds and reset events on odd ones.
  logic        aclk = 1'b0;
  logic        cclk = 1'b0;
  int unsigned cclk_period = 3126;

  always begin
    #(AclkPeriod / 2);
    aclk = ~aclk;
  end

  logic cclk_run = 1'b1;  // low stops cclk, as the clock generator may in self-refresh

  always begin
    #((cclk_period / 2) & ~32'd1);
    if (cclk_run || cclk) cclk = ~cclk;
  end

  // RESETS
  // The synchronizers start from random state, so their outputs are held high
  // until the first reset event. That gives every reset net a falling edge.
  logic aresetn = 1'b1;
  logic cresetn = 1'b1;
  logic reset_kick = 1'b1;
  logic arst_sync_n;
  logic crst_sync_n;
  logic arst_n;
  logic crst_n;

  assign arst_n = arst_sync_n || reset_kick;
  assign crst_n = crst_sync_n || reset_kick;

  fy_reset_sync u_arst_sync (
      .clk_i (aclk),
      .rst_ni(aresetn),
      .rst_no(arst_sync_n)
  );

  fy_reset_sync u_crst_sync (
      .clk_i (cclk),
      .rst_ni(cresetn),
      .rst_no(crst_sync_n)
  );

  // DEVICE UNDER TEST
  logic                           aw_valid;
  logic                           aw_valid_q = 1'b0;
  logic                           aw_ready;
  axi_aw_t                        aw = '0;
  logic                           w_valid = 1'b0;
  logic                           w_ready;
  axi_w_t                         w = '0;
  logic                           b_valid;
  logic                           b_ready = 1'b0;
  axi_b_t                         b;
  logic                           ar_valid;
  logic                           ar_valid_q = 1'b0;
  logic                           ar_ready;
  axi_ar_t                        ar = '0;
  logic                           r_valid;
  logic                           r_ready = 1'b0;
  axi_r_t                         r;
  logic                           active;
  logic                           ctrl_ready = 1'b0;
  port_cfg_t                      cfg;
  logic        [NUM_CHANNELS-1:0] req_valid;
  logic        [NUM_CHANNELS-1:0] req_ready = '0;
  mem_req_t    [NUM_CHANNELS-1:0] req;
  logic        [NUM_CHANNELS-1:0] rob_wr_valid = '0;
  rob_wr_t     [NUM_CHANNELS-1:0] rob_wr = '0;
  logic                           idle;
  port_acfg_t                     acfg;
  logic                           stats_clear = 1'b0;
  port_stats_t                    stats;
  logic                           reset_wake;
  logic                           reset_busy;

  fy_port #(
      .PORT_ID        (PortId),
      .READ_ONLY      (ReadOnly),
      .USE_ARUSER     (UseAruser),
      .MAX_READS      (ReadLimit),
      .ROB_BANK_SLOTS (BankSlots),
      .CMD_FIFO_DEPTH (CmdDepth),
      .DATA_FIFO_DEPTH(DataDepth),
      .READ_FIFO_DEPTH(ReadDepth)
  ) u_dut (
      .aclk_i        (aclk),
      .arst_ni       (arst_n),
      .aw_valid_i    (aw_valid),
      .aw_ready_o    (aw_ready),
      .aw_i          (aw),
      .w_valid_i     (w_valid),
      .w_ready_o     (w_ready),
      .w_i           (w),
      .b_valid_o     (b_valid),
      .b_ready_i     (b_ready),
      .b_o           (b),
      .ar_valid_i    (ar_valid),
      .ar_ready_o    (ar_ready),
      .ar_i          (ar),
      .r_valid_o     (r_valid),
      .r_ready_i     (r_ready),
      .r_o           (r),
      .active_o      (active),
      .acfg_i        (acfg),
      .stats_clear_i (stats_clear),
      .stats_o       (stats),
      .cclk_i        (cclk),
      .crst_ni       (crst_n),
      .ctrl_ready_i  (ctrl_ready),
      .cfg_i         (cfg),
      .req_valid_o   (req_valid),
      .req_ready_i   (req_ready),
      .req_o         (req),
      .rob_wr_valid_i(rob_wr_valid),
      .rob_wr_i      (rob_wr),
      .idle_o        (idle),
      .reset_wake_o  (reset_wake),
      .reset_busy_o  (reset_busy)
  );

  // HELPERS
  function automatic void fail(input string message);
    $display("TEST FAILED at %0t ps: %s", $time, message);
    $fatal(1, message);
  endfunction

  function automatic logic chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  // Read data of a 32-byte block as the controller model returns it.
  function automatic logic [255:0] block_data(input logic [26:0] block);
    logic [255:0] data;
    for (int i = 0; i < 8; i++) begin
      data[32*i+:32] = mix({block, 5'(i)});
    end
    return data;
  endfunction

  // REGIONS
  // Page bits [19:18] select a zone and bits [17:16] the epoch, which changes
  // at every port reset. Zone 0 is read and write, zone 1 read only except
  // its upper half, zone 2 write only, zone 3 switched on and off.
  logic zone3_on = 1'b0;
  logic toggling = 1'b0;  // zone 3 is being switched, so its beats may go either way

  function automatic port_cfg_t make_cfg(input logic zone3_enable, input logic [7:0] deadline);
    port_cfg_t value;
    value = '0;
    value.deadline = deadline;
    value.rate = 16'h0100;
    value.burst = 16'd64;
    value.weight = 8'd1;
    value.starve_bound = 16'd256;
    value.hit_cap = 6'd16;
    value.region[0] = '{
        enable: 1'b1,
        read_ok: 1'b1,
        write_ok: 1'b1,
        base: 20'h00000,
        limit: 20'h3ffff
    };
    value.region[1] = '{
        enable: 1'b1,
        read_ok: 1'b1,
        write_ok: 1'b0,
        base: 20'h40000,
        limit: 20'h7ffff
    };
    value.region[2] = '{
        enable: 1'b1,
        read_ok: 1'b0,
        write_ok: 1'b1,
        base: 20'h80000,
        limit: 20'hbffff
    };
    value.region[3] = '{
        enable: zone3_enable,
        read_ok: 1'b1,
        write_ok: 1'b1,
        base: 20'hc0000,
        limit: 20'hfffff
    };
    value.region[4] = '{
        enable: 1'b0,
        read_ok: 1'b1,
        write_ok: 1'b1,
        base: 20'h00000,
        limit: 20'hfffff
    };
    value.region[5] = '{
        enable: 1'b1,
        read_ok: 1'b0,
        write_ok: 1'b1,
        base: 20'h60000,
        limit: 20'h7ffff
    };
    return value;
  endfunction

  logic [7:0] port_deadline;

  // Written from the region list of the specification, independent of the RTL.
  function automatic logic region_pass(input port_cfg_t value, input logic [31:0] addr,
                                       input logic write);
    logic [19:0] page;
    page = addr[31:12];
    for (int n = 0; n < NUM_REGIONS; n++) begin
      if (value.region[n].enable && (write ? value.region[n].write_ok : value.region[n].read_ok)
          && page >= value.region[n].base && page <= value.region[n].limit) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // TRANSACTIONS
  class axi_txn;
    logic write;
    int unsigned id;
    int unsigned len;
    int unsigned size;
    int unsigned burst;
    logic [31:0] addr;
    logic [7:0] user;
    logic [255:0] wdata[$];
    logic [31:0] wstrb[$];
    logic [26:0] block[$];  // per beat
    logic [31:0] lanes[$];
    logic pass[$];
    logic either[$];  // outcome left free by a region switched during the burst
    int unsigned beats_done;  // R beats seen or W beats sent
    int unsigned admitted;  // write beats seen by the controller model
    int unsigned okay_beats;
    int unsigned error_beats;
    logic reset_hit;  // outstanding across a controller reset
    logic accepted;
    int unsigned down_edge;  // aclk edge of the handshake in a controller reset, or zero
    int unsigned b_count;
    longint unsigned ar_cycle;  // aclk cycle of the AR handshake
  endclass

  int unsigned epoch = 0;
  int unsigned zone3_percent = 10;
  int unsigned id_range = 4;

  // Beat addresses and lanes per the AXI4 formulas.
  function automatic void plan_beats(axi_txn t, input port_cfg_t value);
    int unsigned bytes;
    int unsigned total;
    logic [31:0] aligned;
    logic [31:0] boundary;
    logic [31:0] beat_addr;
    int unsigned lower;
    int unsigned upper;
    bytes = 1 << t.size;
    total = bytes * (t.len + 1);
    aligned = (t.addr / bytes) * bytes;
    boundary = (t.addr / total) * total;
    for (int unsigned n = 0; n <= t.len; n++) begin
      if (t.burst == 0 || n == 0) begin
        beat_addr = t.addr;
      end else begin
        beat_addr = aligned + n * bytes;
        if (t.burst == 2 && beat_addr >= boundary + total) begin
          beat_addr = beat_addr - total;
        end
      end
      lower = beat_addr - (beat_addr / 32) * 32;
      if (t.burst == 0 || n == 0) begin
        upper = aligned + bytes - 1 - (t.addr / 32) * 32;
      end else begin
        upper = lower + bytes - 1;
      end
      t.block.push_back(beat_addr[31:5]);
      t.lanes.push_back((32'hffffffff << lower) & (32'hffffffff >> (31 - upper)));
      t.pass.push_back(region_pass(value, beat_addr, t.write));
      t.either.push_back(beat_addr[31:30] == 2'd3 && toggling);
    end
  endfunction

  function automatic axi_txn new_txn(input logic write);
    axi_txn t;
    int unsigned zone;
    int unsigned bytes;
    int unsigned room;
    int unsigned pick;
    t = new();
    t.write = write;
    t.accepted = 1'b0;
    t.reset_hit = 1'b0;
    t.down_edge = 0;
    t.b_count = 0;
    t.id = $urandom_range(id_range - 1);
    pick = $urandom_range(99);
    t.size = chance(60) ? 5 : $urandom_range(5);
    bytes = 1 << t.size;
    pick = $urandom_range(99);
    t.burst = (pick < 60) ? 1 : (pick < 80) ? 2 : 0;
    pick = $urandom_range(99);
    zone = (pick < zone3_percent) ? 3 : (pick < zone3_percent + 15) ? 1
        : (pick < zone3_percent + 30) ? 2 : 0;
    t.addr = {2'(zone), 2'(epoch), 16'($urandom), 12'($urandom)};
    if (t.burst == 2) begin
      t.len  = (1 << $urandom_range(1, 4)) - 1;
      t.addr = (t.addr / bytes) * bytes;
    end else if (t.burst == 0) begin
      t.len = $urandom_range(7);
    end else begin
      room  = (4096 - ((t.addr / bytes) * bytes) % 4096) / bytes;
      t.len = chance(20) ? $urandom_range(room - 1) : $urandom_range(room > 16 ? 15 : room - 1);
      if (t.len > 255) t.len = 255;
    end
    if (single_beat) begin
      t.len = 0;
      if (t.burst == 2) t.burst = 1;
    end
    if (streaming) begin
      t.size  = 5;
      t.burst = 1;
      t.addr  = {4'(epoch), 16'($urandom), 12'($urandom_range(63)) << 6};
      room    = (4096 - t.addr[11:0]) / 32;
      t.len   = (room > 64) ? 63 : room - 1;
    end
    if (rt_len != 0) begin
      t.size  = 5;
      t.burst = 1;
      t.addr  = {4'(epoch), 16'($urandom), 12'($urandom_range(7)) << 9};
      t.len   = rt_len - 1;
    end
    if (t.len + 1 > len_cap) t.len = len_cap - 1;
    t.user = 8'($urandom);
    for (int unsigned n = 0; n <= t.len; n++) begin
      t.wdata.push_back(
          {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      t.wstrb.push_back(chance(70) ? 32'hffffffff : $urandom);
    end
    plan_beats(t, make_cfg(1'b0, port_deadline));
    return t;
  endfunction

  // SHARED STATE
  int unsigned rt_len = 0;  // beats of every read when nonzero
  int unsigned len_cap = 256;  // most beats of any burst
  logic r_hold = 1'b0;  // R held back without the watchdog
  logic streaming = 1'b0;  // full-size INCR reads and writes at full rate
  logic single_beat = 1'b0;
  axi_txn ar_pending[$];
  axi_txn aw_pending[$];
  axi_txn w_pending[$];  // AW presented, W beats left
  axi_txn rd_by_id[64][$];
  axi_txn wr_order[$];  // AW accepted, B not yet seen
  axi_txn wr_expect[$];  // AW accepted, beats not yet matched at the controller
  logic [7:0] rd_expect[logic [26:0]][$];  // deadlines of the read beats still to come, per block
  int unsigned err_budget[logic [26:0]];
  int unsigned reads_to_send = 0;
  int unsigned writes_to_send = 0;
  int unsigned valid_percent = 70;
  int unsigned r_ready_percent = 70;
  int unsigned b_ready_percent = 70;
  int unsigned admit_percent = 60;
  int unsigned long_latency_percent = 5;
  logic force_issue = 1'b0;  // present AR and AW on the next aclk edge
  int unsigned down_cycles = 0;  // aclk cycles the controller has been down
  int unsigned stall = 0;
  int unsigned old_inflight = 0;  // reads issued before the last port reset, still in flight

  // COUNTERS
  int unsigned n_r_okay = 0;
  int unsigned n_r_region = 0;
  int unsigned n_r_flush = 0;
  int unsigned n_r_phy_err = 0;
  int unsigned n_interleave = 0;
  int unsigned n_mixed = 0;
  int unsigned n_b_okay = 0;
  int unsigned n_b_slverr = 0;
  int unsigned n_b_flush = 0;
  int unsigned n_wr_admit = 0;
  int unsigned n_rd_admit = 0;
  int unsigned n_port_resets = 0;
  int unsigned n_held_returns = 0;
  int unsigned n_ctrl_resets = 0;
  int unsigned n_first_cycle = 0;
  int unsigned n_flush_in_reset = 0;
  int unsigned n_nested_resets = 0;
  int unsigned n_stopped_resets = 0;
  int unsigned n_short_resets = 0;
  int unsigned n_window_ar[4] = '{default: 0};  // taken on aclk edge n of a controller reset
  int unsigned n_window_aw[4] = '{default: 0};
  int unsigned max_reads = 0;
  int unsigned max_writes = 0;
  int unsigned stream_r_beats = 0;
  int unsigned stream_w_beats = 0;
  int unsigned stream_cycles = 0;

  // COUNTER AND REAL-TIME LIMIT MODEL
  // Written from the counter and RT_LIMIT paragraphs of the specification.
  // Values read out at a clear are added to taken_*, so the counter after
  // the clear plus everything taken must equal the model.
  longint unsigned aclk_cycle = 0;
  longint unsigned model_rd_bytes = 0;
  longint unsigned model_wr_bytes = 0;
  longint unsigned model_lat_sum = 0;
  longint unsigned model_lat_max = 0;
  longint unsigned model_lat_count = 0;
  longint unsigned taken_rd_bytes = 0;
  longint unsigned taken_wr_bytes = 0;
  longint unsigned taken_lat_sum = 0;
  longint unsigned taken_lat_max = 0;
  longint unsigned taken_lat_count = 0;
  int unsigned rt_out = 0;  // beats accepted and not yet returned
  int unsigned rt_out_max = 0;
  int unsigned rt_reads_max = 0;
  int unsigned n_clears = 0;
  int unsigned n_counter_checks = 0;
  int unsigned n_long_latency = 0;

  function automatic void model_counters_reset();
    model_rd_bytes = 0;
    model_wr_bytes = 0;
    model_lat_sum = 0;
    model_lat_max = 0;
    model_lat_count = 0;
    taken_rd_bytes = 0;
    taken_wr_bytes = 0;
    taken_lat_sum = 0;
    taken_lat_max = 0;
    taken_lat_count = 0;
    rt_out = 0;
  endfunction

  function automatic void model_ar(axi_txn t);
    int unsigned open;
    t.ar_cycle = aclk_cycle;
    if (ReadOnly) begin
      // A burst over the limit is allowed only with no beat out.
      if (rt_out + t.len + 1 > int'(acfg.rt_limit) && rt_out != 0) begin
        fail($sformatf(
             "AR of %0d beats accepted with %0d beats out, RT_LIMIT %0d",
             t.len + 1,
             rt_out,
             acfg.rt_limit
             ));
      end
      rt_out += t.len + 1;
      if (rt_out > rt_out_max) rt_out_max = rt_out;
      open = 0;
      for (int i = 0; i < 64; i++) open += rd_by_id[i].size();
      if (open + 1 > rt_reads_max) rt_reads_max = open + 1;
    end
  endfunction

  function automatic void model_r(axi_txn t, input logic last);
    longint unsigned latency;
    model_rd_bytes += 1 << t.size;
    if (ReadOnly) begin
      if (rt_out == 0) fail("R beat with no accepted beat out");
      else rt_out--;
    end
    if (last) begin
      latency = aclk_cycle - t.ar_cycle;
      if (latency > 65535) n_long_latency++;
      model_lat_sum += latency;
      if (latency > model_lat_max) model_lat_max = latency;
      model_lat_count++;
    end
  endfunction

  function automatic longint unsigned saturate(input longint unsigned value,
                                               input longint unsigned ceiling);
    return (value > ceiling) ? ceiling : value;
  endfunction

  function automatic void check_counters();
    longint unsigned seen_max;
    n_counter_checks++;
    if (taken_rd_bytes + stats.rd_bytes != model_rd_bytes) begin
      fail(
          $sformatf(
          "read bytes %0d + %0d taken, expected %0d", stats.rd_bytes, taken_rd_bytes, model_rd_bytes
          ));
    end
    if (taken_wr_bytes + stats.wr_bytes != model_wr_bytes) begin
      fail($sformatf(
           "write bytes %0d + %0d taken, expected %0d",
           stats.wr_bytes,
           taken_wr_bytes,
           model_wr_bytes
           ));
    end
    if (taken_lat_count + stats.lat_count != model_lat_count) begin
      fail($sformatf(
           "reads counted %0d + %0d taken, expected %0d",
           stats.lat_count,
           taken_lat_count,
           model_lat_count
           ));
    end
    if (taken_lat_sum + stats.lat_sum != saturate(model_lat_sum, 64'hFFFF_FFFF)) begin
      fail($sformatf(
           "latency sum %0d + %0d taken, expected %0d", stats.lat_sum, taken_lat_sum, model_lat_sum
           ));
    end
    seen_max = (taken_lat_max > stats.lat_max) ? taken_lat_max : stats.lat_max;
    if (seen_max != saturate(model_lat_max, 65535)) begin
      fail($sformatf("latency max %0d, expected %0d", seen_max, model_lat_max));
    end
  endfunction

  function automatic logic work_pending();
    logic busy;
    busy = ar_pending.size() != 0 || aw_pending.size() != 0 || w_pending.size() != 0
        || wr_order.size() != 0 || reads_to_send != 0 || writes_to_send != 0;
    for (int i = 0; i < 64; i++) begin
      busy |= rd_by_id[i].size() != 0;
    end
    return busy;
  endfunction

  function automatic void drop_all();
    ar_pending.delete();
    aw_pending.delete();
    w_pending.delete();
    wr_order.delete();
    wr_expect.delete();
    rd_expect.delete();
    for (int i = 0; i < 64; i++) begin
      rd_by_id[i].delete();
    end
  endfunction

  // AXI MASTER AND CHECKS
  // An access prepared in reset is presented as the reset ends, so the port
  // sees it on its first clock edge out of reset.
  int unsigned last_r_id = 0;
  logic last_r_open = 1'b0;
  logic first_ar = 1'b0;
  logic first_aw = 1'b0;

  assign ar_valid = ar_valid_q || (first_ar && arst_n);
  assign aw_valid = aw_valid_q || (first_aw && arst_n);

  always @(posedge aclk) begin
    aclk_cycle++;
    if (!arst_n) begin
      model_counters_reset();
      if (stats != '0) fail("counters not cleared by the port reset");
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
      w_valid <= 1'b0;
      if (force_issue && !first_ar && ar_pending.size() != 0) begin
        first_ar <= 1'b1;
        ar.id <= 6'(ar_pending[0].id);
        ar.addr <= ar_pending[0].addr;
        ar.len <= 8'(ar_pending[0].len);
        ar.size <= 3'(ar_pending[0].size);
        ar.burst <= axi_burst_e'(ar_pending[0].burst);
        ar.user <= ar_pending[0].user;
      end
      if (force_issue && !first_aw && aw_pending.size() != 0) begin
        first_aw <= 1'b1;
        aw.id <= 6'(aw_pending[0].id);
        aw.addr <= aw_pending[0].addr;
        aw.len <= 8'(aw_pending[0].len);
        aw.size <= 3'(aw_pending[0].size);
        aw.burst <= axi_burst_e'(aw_pending[0].burst);
        w_pending.push_back(aw_pending[0]);
      end
      r_ready <= 1'b0;
      b_ready <= 1'b0;
      last_r_open = 1'b0;
      if (ar_ready || aw_ready || w_ready || r_valid || b_valid) begin
        fail("port drives a handshake signal in reset");
      end
    end else begin
      logic progress;
      progress = 1'b0;
      if (stats_clear) begin
        taken_rd_bytes += stats.rd_bytes;
        taken_wr_bytes += stats.wr_bytes;
        taken_lat_sum += stats.lat_sum;
        taken_lat_count += stats.lat_count;
        if (stats.lat_max > taken_lat_max) taken_lat_max = stats.lat_max;
        n_clears++;
      end
      down_cycles = (!cresetn || !crst_n || !ctrl_ready) ? down_cycles + 1 : 0;

      if (ReadOnly && (aw_ready || w_ready || b_valid))
        fail("write channel active on a read-only port");

      // FIRST EDGE OUT OF PORT RESET
      if (first_ar || first_aw) begin
        if (!ar_valid || (!ReadOnly && !aw_valid)) fail("first-cycle access not presented");
        n_first_cycle++;
        if (first_ar) ar_valid_q <= 1'b1;
        if (first_aw) aw_valid_q <= 1'b1;
        first_ar <= 1'b0;
        first_aw <= 1'b0;
      end

      // AR
      if (ar_valid && ar_ready) begin
        axi_txn t;
        t = ar_pending.pop_front();
        progress = 1'b1;
        if (down_cycles >= DownCycles) fail("AR accepted while the controller is down");
        if (old_inflight != 0) fail("AR accepted before the reads of a port reset drained");
        t.accepted  = 1'b1;
        t.reset_hit = down_cycles != 0;
        t.down_edge = down_cycles;
        if (down_cycles != 0) n_window_ar[down_cycles]++;
        model_ar(t);
        rd_by_id[t.id].push_back(t);
        begin
          int unsigned open;
          open = 0;
          for (int i = 0; i < 64; i++) open += rd_by_id[i].size();
          if (open > ReadLimit) fail($sformatf("%0d reads outstanding", open));
          if (open > max_reads) max_reads = open;
        end
        // A read taken after the controller reset fell must never reach DRAM.
        for (int n = 0; n <= t.len && down_cycles == 0; n++) begin
          if (t.pass[n] || t.either[n]) begin
            rd_expect[t.block[n]].push_back(UseAruser ? t.user : port_deadline);
          end
        end
      end
      if (!ar_valid || ar_ready) begin
        if (ar_pending.size() != 0 && (force_issue || chance(valid_percent))) begin
          ar_valid_q <= 1'b1;
          ar.id <= 6'(ar_pending[0].id);
          ar.addr <= ar_pending[0].addr;
          ar.len <= 8'(ar_pending[0].len);
          ar.size <= 3'(ar_pending[0].size);
          ar.burst <= axi_burst_e'(ar_pending[0].burst);
          ar.user <= ar_pending[0].user;
        end else begin
          ar_valid_q <= 1'b0;
        end
      end

      // AW
      if (aw_valid && aw_ready) begin
        axi_txn t;
        t = aw_pending.pop_front();
        progress = 1'b1;
        if (down_cycles >= DownCycles) fail("AW accepted while the controller is down");
        if (old_inflight != 0) fail("AW accepted before the reads of a port reset drained");
        t.accepted  = 1'b1;
        t.reset_hit = down_cycles != 0;
        t.down_edge = down_cycles;
        if (down_cycles != 0) n_window_aw[down_cycles]++;
        wr_order.push_back(t);
        if (wr_order.size() > MAX_WRITES)
          fail($sformatf("%0d writes outstanding", wr_order.size()));
        if (wr_order.size() > max_writes) max_writes = wr_order.size();
        if (!t.reset_hit) wr_expect.push_back(t);
      end
      if (!aw_valid || aw_ready) begin
        if (aw_pending.size() != 0 && (force_issue || chance(valid_percent))) begin
          aw_valid_q <= 1'b1;
          aw.id <= 6'(aw_pending[0].id);
          aw.addr <= aw_pending[0].addr;
          aw.len <= 8'(aw_pending[0].len);
          aw.size <= 3'(aw_pending[0].size);
          aw.burst <= axi_burst_e'(aw_pending[0].burst);
          w_pending.push_back(aw_pending[0]);
        end else begin
          aw_valid_q <= 1'b0;
        end
      end

      // W
      if (w_valid && w_ready) begin
        progress = 1'b1;
        if (!w_pending[0].accepted) fail("W accepted before its AW");
        model_wr_bytes += 1 << w_pending[0].size;
        if (old_inflight != 0) fail("W accepted before the reads of a port reset drained");
        w_pending[0].beats_done++;
        if (w_pending[0].beats_done > w_pending[0].len) void'(w_pending.pop_front());
      end
      if (!w_valid || w_ready) begin
        if (w_pending.size() != 0 && chance(valid_percent)) begin
          w_valid <= 1'b1;
          w.data  <= w_pending[0].wdata[w_pending[0].beats_done];
          w.strb  <= w_pending[0].wstrb[w_pending[0].beats_done];
          w.last  <= w_pending[0].beats_done == w_pending[0].len;
        end else begin
          w_valid <= 1'b0;
        end
      end

      // R
      if (r_valid && r_ready) begin
        axi_txn t;
        int unsigned k;
        progress = 1'b1;
        if (rd_by_id[r.id].size() == 0) fail($sformatf("R beat for ID %0d with no read", r.id));
        t = rd_by_id[r.id][0];
        k = t.beats_done;
        model_r(t, r.last);
        if (last_r_open && last_r_id != int'(r.id)) n_interleave++;
        if (r.last != (k == t.len))
          fail($sformatf("RLAST %0b on beat %0d of %0d", r.last, k, t.len));
        if (r.resp == RESP_OKAY) begin
          if (!t.pass[k] && !t.either[k]) fail($sformatf("OKAY for a beat outside the regions"));
          if (t.down_edge != 0) begin
            fail($sformatf(
                 "OKAY for a read taken on aclk edge %0d of a controller reset", t.down_edge));
          end
          if (r.data != block_data(t.block[k])) begin
            fail($sformatf("R data mismatch ID %0d beat %0d block %h", r.id, k, t.block[k]));
          end
          n_r_okay++;
          t.okay_beats++;
        end else if (r.resp == RESP_SLVERR) begin
          if (r.data != '0) fail("SLVERR beat with nonzero data");
          if (!t.pass[k]) begin
            n_r_region++;
          end else if (t.reset_hit) begin
            n_r_flush++;
          end else if (err_budget.exists(t.block[k]) && err_budget[t.block[k]] != 0) begin
            err_budget[t.block[k]]--;
            n_r_phy_err++;
          end else if (!t.either[k]) begin
            fail($sformatf("unexpected SLVERR ID %0d beat %0d block %h", r.id, k, t.block[k]));
          end
          t.error_beats++;
        end else begin
          fail("RRESP neither OKAY nor SLVERR");
        end
        t.beats_done++;
        last_r_id   = r.id;
        last_r_open = !r.last;
        if (r.last) begin
          if (t.okay_beats != 0 && t.error_beats != 0 && toggling) n_mixed++;
          void'(rd_by_id[r.id].pop_front());
        end
      end
      r_ready <= !r_hold && chance(r_ready_percent);

      // B
      if (b_valid && b_ready) begin
        axi_txn t;
        progress = 1'b1;
        if (wr_order.size() == 0) fail("B with no write");
        t = wr_order.pop_front();
        if (int'(b.id) != t.id) fail($sformatf("BID %0d, expected %0d", b.id, t.id));
        if (t.beats_done != t.len + 1) fail("B before the last W beat");
        t.b_count++;
        if (t.down_edge != 0 && b.resp != RESP_SLVERR) begin
          fail($sformatf(
               "BRESP %0d for a write taken on aclk edge %0d of a controller reset",
               b.resp,
               t.down_edge
               ));
        end
        if (t.reset_hit) begin
          if (b.resp == RESP_SLVERR) n_b_flush++;
          if (b.resp != RESP_SLVERR && b.resp != RESP_OKAY) fail("BRESP neither OKAY nor SLVERR");
        end else begin
          if (b.resp != ((t.admitted == t.len + 1) ? RESP_OKAY : RESP_SLVERR)) begin
            fail($sformatf("BRESP %0d with %0d of %0d beats admitted", b.resp, t.admitted, t.len + 1
                 ));
          end
          if (b.resp == RESP_OKAY) n_b_okay++;
          else n_b_slverr++;
          if (t.admitted != 0 && t.admitted != t.len + 1) n_mixed++;
        end
      end
      b_ready <= chance(b_ready_percent);

      // RATE
      if (streaming) begin
        stream_cycles++;
        if (r_valid && r_ready) stream_r_beats++;
        if (w_valid && w_ready) stream_w_beats++;
      end

      // GENERATOR
      if (reads_to_send != 0 && ar_pending.size() < 3) begin
        ar_pending.push_back(new_txn(1'b0));
        reads_to_send--;
      end
      if (writes_to_send != 0 && aw_pending.size() < 3) begin
        aw_pending.push_back(new_txn(1'b1));
        writes_to_send--;
      end
      force_issue = 1'b0;

      // WATCHDOG
      if (progress || !work_pending() || r_hold) begin
        stall = 0;
      end else if (++stall > StallCycles) begin
        fail("watchdog: no AXI handshake while work is pending");
      end
    end
  end

  // CONTROLLER MODEL
  typedef struct {
    logic [ROB_SLOT_W-1:0] slot;
    logic [26:0]           block;
    longint unsigned       due;
    logic                  old;
  } issued_t;

  issued_t issued[NUM_CHANNELS][$];
  longint unsigned cclk_cycle = 0;
  longint unsigned last_due[NUM_CHANNELS];
  longint unsigned hold_until = 0;
  int unsigned init_wait = 0;
  logic slot_busy[NUM_CHANNELS][64];
  int unsigned busy_cycles = 0;  // cclk cycles with a read of this port in flight
  logic watch_idle = 1'b0;  // no traffic, so idle_o must stay high through a port reset

  // Beat of the oldest expected write that the next admission is matched against.
  int unsigned wr_cursor = 0;

  // PORT RESET WINDOW
  // Written from the port reset rule of the specification: for four aclk
  // cycles and then four cclk cycles after aresetn falls, requests queued
  // before the reset may still be admitted. After that only an offer already
  // waiting on a channel may be, once, and nothing else.
  logic        late_window = 1'b0;
  logic        late_held[NUM_CHANNELS] = '{default: 1'b0};
  axi_txn      wr_late[$];  // expected writes from before the last port reset
  int unsigned wr_late_cursor = 0;
  int unsigned n_late_reads = 0;
  int unsigned n_late_writes = 0;
  int unsigned n_late_held = 0;

  function automatic logic write_matches(axi_txn t, int unsigned k, input mem_req_t value);
    logic [31:0] strb;
    strb = t.wstrb[k] & t.lanes[k];
    if (value.baddr != t.block[k] || value.strb != strb) return 1'b0;
    for (int i = 0; i < 32; i++) begin
      if (strb[i] && value.data[8*i+:8] != t.wdata[k][8*i+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Takes the admitted write off the expected beats in AW order. Beats that
  // failed their region are passed over, and so are beats whose outcome is free.
  function automatic void admit_write(ref axi_txn queue[$], ref int unsigned cursor,
                                     input mem_req_t value);
    forever begin
      axi_txn t;
      if (queue.size() == 0) fail($sformatf("write to block %h not expected", value.baddr));
      t = queue[0];
      if (cursor > t.len) begin
        void'(queue.pop_front());
        cursor = 0;
        continue;
      end
      if (!t.pass[cursor] && !t.either[cursor]) begin
        cursor++;
        continue;
      end
      if (write_matches(t, cursor, value)) begin
        t.admitted++;
        cursor++;
        if (cursor > t.len) begin
          void'(queue.pop_front());
          cursor = 0;
        end
        return;
      end
      if (t.either[cursor]) begin
        cursor++;
        continue;
      end
      fail($sformatf(
           "write to block %h strb %h does not match beat %0d of block %h",
           value.baddr,
           value.strb,
           cursor,
           t.block[cursor]
           ));
    end
  endfunction

  always @(posedge cclk) begin
    cclk_cycle++;
    if (!crst_n) begin
      req_ready    <= '0;
      rob_wr_valid <= '0;
      ctrl_ready   <= 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        issued[c].delete();
        last_due[c] = 0;
        for (int s = 0; s < 64; s++) slot_busy[c][s] = 1'b0;
        late_held[c] = 1'b0;
      end
      old_inflight = 0;
    end else begin
      if (!ctrl_ready) begin
        if (init_wait == 0) ctrl_ready <= 1'b1;
        else init_wait--;
      end
      cfg <= make_cfg(zone3_on, port_deadline);

      // idle_o follows the count of reads in flight two cycles late.
      busy_cycles = (issued[0].size() != 0 || issued[1].size() != 0) ? busy_cycles + 1 : 0;
      if (busy_cycles > 2 && idle) fail("idle_o high while a read is in flight");
      if (watch_idle && !idle) fail("idle_o low in a port reset with no traffic");

      for (int c = 0; c < NUM_CHANNELS; c++) begin
        // ADMISSION
        if (req_valid[c] && req_ready[c]) begin
          mem_req_t value;
          logic late;
          value = req[c];
          if (int'(value.port) != PortId) fail("request with the wrong port number");
          if (addr_channel(value.baddr) != 1'(c)) fail("request on the wrong channel");
          late = value.baddr[24:23] != 2'(epoch);
          if (late) begin
            if (!late_window && !late_held[c]) begin
              fail($sformatf("request from before a port reset admitted on channel %0d", c));
            end
            if (!late_window) n_late_held++;
          end
          if (!ctrl_ready) fail("request offered before the controller is ready");
          if (value.write) begin
            if (value.deadline != port_deadline) fail("write deadline differs from PORT_DEADLINE");
            if (late) begin
              admit_write(wr_late, wr_late_cursor, value);
              n_late_writes++;
            end else begin
              admit_write(wr_expect, wr_cursor, value);
            end
            n_wr_admit++;
          end else begin
            issued_t entry;
            longint unsigned latency;
            begin
              int found[$];
              if (!rd_expect.exists(value.baddr)) begin
                fail($sformatf("read of block %h not expected", value.baddr));
              end
              found = rd_expect[value.baddr].find_first_index(x) with (x == value.deadline);
              if (found.size() == 0) begin
                fail($sformatf(
                     "read of block %h with deadline %h not expected", value.baddr, value.deadline
                     ));
              end
              rd_expect[value.baddr].delete(found[0]);
            end
            if (slot_busy[c][value.slot])
              fail($sformatf("ROB slot %0d reused in flight", value.slot));
            slot_busy[c][value.slot] = 1'b1;
            latency = streaming ? 8 :
                chance(long_latency_percent) ? $urandom_range(300, 100) : $urandom_range(40, 4);
            entry.slot = value.slot;
            entry.block = value.baddr;
            entry.due = (cclk_cycle + latency > last_due[c] + 1) ? cclk_cycle + latency
                : last_due[c] + 1;
            entry.old = late;
            if (late) begin
              old_inflight++;
              n_late_reads++;
            end
            last_due[c] = entry.due;
            issued[c].push_back(entry);
            n_rd_admit++;
          end
        end
        late_held[c] = (late_window || late_held[c]) && req_valid[c] && !req_ready[c];
        req_ready[c] <= chance(admit_percent);

        // RETURN IN ISSUE ORDER
        rob_wr_valid[c] <= 1'b0;
        if (issued[c].size() != 0 && issued[c][0].due <= cclk_cycle
            && !(issued[c][0].old && cclk_cycle < hold_until)) begin
          issued_t entry;
          rob_wr_t value;
          entry = issued[c].pop_front();
          slot_busy[c][entry.slot] = 1'b0;
          value.port = PORT_W'(PortId);
          value.slot = entry.slot;
          value.err = !entry.old && chance(2);
          value.data = value.err ? {8{$urandom}} : block_data(entry.block);
          if (value.err) err_budget[entry.block]++;
          if (entry.old) old_inflight--;
          rob_wr_valid[c] <= 1'b1;
          rob_wr[c] <= value;
        end
      end
    end
  end

  // REQUEST HANDSHAKE
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_req_check
    logic     wait_q = 1'b0;
    mem_req_t held_q;

    // A waiting offer must stay through a port reset as well.
    always @(posedge cclk) begin
      if (crst_n) begin
        if (wait_q && (!req_valid[c] || req[c] != held_q)) fail("request changed before admission");
      end
      wait_q <= req_valid[c] && !req_ready[c];
      held_q <= req[c];
    end
  end

  // RESPONSES AT A CONTROLLER RESET EDGE
  // A beat pushed into the R or B crossing in the cclk edge where the
  // controller reset asserts can be torn in silicon, so the front must never
  // take it. A reset event 1 ps after the edge stands for one inside it. In
  // the metastability build the reset notice and the two write pointers
  // resolve a changed input one cycle late at random, so every order of
  // notice and pointer occurs.
  longint      r_push_time = -10;
  longint      b_push_time = -10;
  logic        r_push_next = 1'b0;
  logic        b_push_next = 1'b0;
  int          r_next_ptr = 0;
  int          b_next_ptr = 0;
  int          r_push_ptr = 0;
  int          b_push_ptr = 0;
  logic        r_suspect = 1'b0;
  logic        b_suspect = 1'b0;
  int          r_suspect_ptr = 0;
  int          b_suspect_ptr = 0;
  int unsigned n_edge_r_beats = 0;
  int unsigned n_edge_b_beats = 0;

`ifdef TB_METASTABILITY
  initial begin
    u_dut.u_reset.u_a_ctrl_sync.random_delay = 1'b1;
    u_dut.u_r_fifo.u_wptr_sync.random_delay = 1'b1;
    u_dut.g_write.u_b_fifo.u_wptr_sync.random_delay = 1'b1;
  end
`endif

  logic r_push_now;
  logic b_push_now;

  assign r_push_now = u_dut.r_back_push && u_dut.r_fifo_ready && u_dut.b_rst_n;
  assign b_push_now = u_dut.b_push && u_dut.b_space && u_dut.b_rst_n;

  always @(negedge cclk) begin
    r_push_next = r_push_now;
    r_next_ptr  = int'(u_dut.u_r_fifo.w_ptr_gray_q);
    b_push_next = b_push_now;
`ifndef TB_READ_ONLY
    b_next_ptr = int'(u_dut.g_write.u_b_fifo.w_ptr_gray_q);
`endif
  end

  always @(posedge cclk) begin
    if (r_push_next) begin
      r_push_time = $time;
      r_push_ptr  = r_next_ptr;
    end
    if (b_push_next) begin
      b_push_time = $time;
      b_push_ptr  = b_next_ptr;
    end
  end

  always @(negedge crst_n) begin
    if ($time - r_push_time <= 1) begin
      r_suspect     = 1'b1;
      r_suspect_ptr = r_push_ptr;
      n_edge_r_beats++;
    end
    if ($time - b_push_time <= 1) begin
      b_suspect     = 1'b1;
      b_suspect_ptr = b_push_ptr;
      n_edge_b_beats++;
    end
  end

  // The crossings are reset by the handshake before they carry anything new.
  always @(negedge u_dut.a_rst_n) begin
    r_suspect = 1'b0;
    b_suspect = 1'b0;
  end

  always @(negedge aclk) begin
    if (r_suspect && u_dut.r_front_pop && int'(u_dut.u_r_fifo.r_ptr_gray_q) == r_suspect_ptr) begin
      fail("R beat pushed in the edge of a controller reset taken by the front");
    end
`ifndef TB_READ_ONLY
    if (b_suspect && u_dut.b_front_pop
        && int'(u_dut.g_write.u_b_fifo.r_ptr_gray_q) == b_suspect_ptr) begin
      fail("B response pushed in the edge of a controller reset taken by the front");
    end
`endif
  end

  // SEQUENCE
  task automatic wait_aclk(input int unsigned cycles);
    repeat (cycles) @(posedge aclk);
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while (work_pending() || issued[0].size() != 0 || issued[1].size() != 0) begin
      @(posedge aclk);
      if (++guard > 400000) fail("traffic did not drain");
    end
    wait_aclk(200);
    if (!idle) fail("idle_o low after traffic drained");
    if (active) fail("active_o high after traffic drained");
    check_counters();
    rd_expect.delete();
    wr_expect.delete();
    wr_late.delete();
    wr_cursor = 0;
  endtask

  task automatic traffic(input int unsigned count);
    reads_to_send  = count;
    writes_to_send = ReadOnly ? 0 : count;
  endtask

  // Phase of a reset event: after an aclk edge, or at a given offset in ps
  // after a cclk edge. Offsets are odd, so the event never meets an edge.
  // AtResponse places the event 1 ps after a cclk edge that pushes a
  // response into a crossing, R or B as chosen by response_pick.
  localparam int AtResponse = -2;
  logic response_pick = 1'b0;  // B

  task automatic reset_point(input int phase);
    if (phase == AtResponse) begin
      int unsigned guard;
      guard = 0;
      do begin
        @(negedge cclk);
        if (++guard > 100000) fail("no response push met by a reset event");
      end while (!(response_pick ? b_push_now : r_push_now));
      @(posedge cclk);
      #1;
    end else if (phase < 0) begin
      #1;
    end else begin
      @(posedge cclk);
      #(phase);
    end
  endtask

  task automatic port_reset_begin();
    logic [7:0] saved_rd[logic [26:0]][$];
    n_port_resets++;
    reads_to_send  = 0;
    writes_to_send = 0;
    // Requests queued before the reset may still be admitted in the window.
    saved_rd = rd_expect;
    wr_late = wr_expect;
    wr_late_cursor = wr_cursor;
    drop_all();
    rd_expect = saved_rd;
    wr_cursor = 0;
    epoch = (epoch + 1) % 4;
    late_window = 1'b1;
    fork
      begin
        repeat (4) @(posedge aclk);
        repeat (4) @(posedge cclk);
        #1;
        late_window = 1'b0;
      end
    join_none
    // Reads in flight are held back so that the port must wait for them.
    old_inflight = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      foreach (issued[c][i]) issued[c][i].old = 1'b1;
      old_inflight += issued[c].size();
    end
    if (old_inflight != 0) n_held_returns++;
    hold_until = cclk_cycle + $urandom_range(400, 20);
  endtask

  task automatic port_reset(input int phase = -1);
    wait_aclk((phase < 0) ? $urandom_range(600, 50) : $urandom_range(120, 10));
    reset_point(phase);
    aresetn = 1'b0;
    port_reset_begin();
    wait_aclk($urandom_range(20, 1));
    @(negedge aclk);
    #1;
    ar_pending.push_back(new_txn(1'b0));
    if (!ReadOnly) aw_pending.push_back(new_txn(1'b1));
    force_issue = 1'b1;
    @(posedge aclk);
    #1;
    aresetn = 1'b1;
    traffic(40);
    @(posedge arst_n);
    force_issue = 1'b0;
  endtask

  task automatic ctrl_reset_begin();
    cresetn = 1'b0;
    n_ctrl_resets++;
    // Everything outstanding is answered with SLVERR or was already answered.
    for (int i = 0; i < 64; i++) begin
      foreach (rd_by_id[i][j]) rd_by_id[i][j].reset_hit = 1'b1;
    end
    foreach (wr_order[i]) wr_order[i].reset_hit = 1'b1;
    // Nothing queued before the reset may be admitted after it.
    wr_expect.delete();
    wr_cursor = 0;
    wr_late.delete();
    rd_expect.delete();
    reads_to_send = 0;
    writes_to_send = 0;
    init_wait = $urandom_range(300, 0);
  endtask

  // A short pulse ends before the reset can reach the port through its aclk
  // half, and nothing queued before it may be admitted after it.
  task automatic ctrl_reset(input logic hold_stopped, input int phase = -1,
                            input logic short_pulse = 1'b0);
    wait_aclk((phase == -1) ? $urandom_range(600, 50) : $urandom_range(120, 10));
    reset_point(phase);
    ctrl_reset_begin();
    if (short_pulse) begin
      repeat ($urandom_range(3, 1)) @(posedge cclk);
      #1;
      cresetn = 1'b1;
      n_short_resets++;
      traffic(40);
      return;
    end
    wait_aclk($urandom_range(30, 1 + NoticeSlip));
    // Every accepted transaction must be answered while the controller is
    // still in reset, here also with cclk stopped.
    if (hold_stopped) begin
      int unsigned guard;
      logic open;
      repeat (2) @(posedge cclk);
      cclk_run = 1'b0;
      guard = 0;
      do begin
        @(posedge aclk);
        open = wr_order.size() != 0;
        for (int i = 0; i < 64; i++) open |= rd_by_id[i].size() != 0;
        if (++guard > 20000) fail("accepted transactions not answered during a controller reset");
      end while (open);
      n_flush_in_reset++;
      cclk_run = 1'b1;
    end
    // The access is presented before the reset ends and must still be
    // presented, not yet accepted, on the first aclk edge after it.
    ar_pending.push_back(new_txn(1'b0));
    if (!ReadOnly) aw_pending.push_back(new_txn(1'b1));
    force_issue = 1'b1;
    repeat (2) @(posedge aclk);
    @(negedge cclk);
    #1;
    cresetn = 1'b1;
    @(posedge aclk);
    if (!ar_valid || (!ReadOnly && !aw_valid)) fail("first-cycle access not presented");
    n_first_cycle++;
    traffic(40);
  endtask

  // ADDRESS ON THE THIRD EDGE OF A CONTROLLER RESET
  // An AR and an AW are presented for the third aclk edge after cresetn
  // falls. With the reset notice resolving one cycle late the port takes
  // them there, and they must be answered with SLVERR before the reset ends.
  // With the notice in time they must wait and become the first accesses
  // after the reset. A second pair is presented across the release, whose
  // notice resolves in the same way.
  int unsigned n_third_late = 0;
  int unsigned n_third_nominal = 0;

  task automatic ctrl_reset_third_edge(input logic late);
    axi_txn ar_third;
    axi_txn aw_third;
    axi_txn ar_after;
    axi_txn aw_after;
    int unsigned guard;
`ifdef TB_METASTABILITY
    u_dut.u_reset.u_a_ctrl_sync.random_delay = 1'b0;
    u_dut.u_reset.u_a_ctrl_sync.always_late  = late;
`else
    if (late) fail("a late reset notice needs the metastability build");
`endif
    wait_aclk($urandom_range(40, 10));
    #1;
    ctrl_reset_begin();

    // PRESENT FOR THE THIRD EDGE
    @(posedge aclk);
    #1;
    ar_third = new_txn(1'b0);
    ar_pending.push_back(ar_third);
    if (!ReadOnly) begin
      aw_third = new_txn(1'b1);
      aw_pending.push_back(aw_third);
    end
    force_issue = 1'b1;
    @(posedge aclk);
    #1;
    if (ar_third.accepted || !ar_valid || (!ReadOnly && (aw_third.accepted || !aw_valid))) begin
      fail("third-edge access not presented");
    end
    @(posedge aclk);
    #1;
    if (down_cycles != 3) fail($sformatf("third edge counted as %0d", down_cycles));

    // TAKEN AND ANSWERED, OR HELD
    if (late) begin
      if (!ar_third.accepted || ar_third.down_edge != 3) fail("AR not taken on the third edge");
      if (!ReadOnly && (!aw_third.accepted || aw_third.down_edge != 3)) begin
        fail("AW not taken on the third edge");
      end
      guard = 0;
      while (ar_third.beats_done <= ar_third.len || (!ReadOnly && aw_third.b_count == 0)) begin
        @(posedge aclk);
        if (++guard > 20000) fail("third-edge access not answered during the controller reset");
      end
      #1;
      if (ar_third.error_beats != ar_third.len + 1 || ar_third.okay_beats != 0) begin
        fail($sformatf(
             "third-edge AR answered with %0d SLVERR and %0d OKAY beats of %0d",
             ar_third.error_beats,
             ar_third.okay_beats,
             ar_third.len + 1
             ));
      end
      n_third_late++;
    end else begin
      if (ar_third.accepted || (!ReadOnly && aw_third.accepted)) begin
        fail("address taken on the third edge with the reset notice in time");
      end
      n_third_nominal++;
    end
    if (cresetn) fail("controller reset ended during the third-edge case");

    // ACCESS ACROSS THE RELEASE
    ar_after = new_txn(1'b0);
    ar_pending.push_back(ar_after);
    if (!ReadOnly) begin
      aw_after = new_txn(1'b1);
      aw_pending.push_back(aw_after);
    end
    force_issue = 1'b1;
    wait_aclk($urandom_range(20, 2));
    @(negedge cclk);
    #1;
    cresetn = 1'b1;
    @(posedge aclk);
    if (!ar_valid || (!ReadOnly && !aw_valid)) fail("first-cycle access not presented");
    n_first_cycle++;
    wait_idle();

    // Every address is answered once, and none presented across the release
    // is taken before the controller is ready.
    if (!ar_after.accepted || ar_after.down_edge != 0
        || ar_after.beats_done != ar_after.len + 1) begin
      fail("AR presented across the release not served after the reset");
    end
    if (!late && (ar_third.down_edge != 0 || ar_third.beats_done != ar_third.len + 1)) begin
      fail("AR held through the reset not served after it");
    end
    if (!ReadOnly) begin
      if (aw_third.b_count != 1 || aw_after.b_count != 1 || aw_after.down_edge != 0) begin
        fail($sformatf(
             "B count %0d and %0d for the AW pair of a third-edge case",
             aw_third.b_count,
             aw_after.b_count
             ));
      end
      if (!late && aw_third.down_edge != 0) fail("AW held through the reset taken inside it");
    end
`ifdef TB_METASTABILITY
    u_dut.u_reset.u_a_ctrl_sync.always_late  = 1'b0;
    u_dut.u_reset.u_a_ctrl_sync.random_delay = 1'b1;
`endif
  endtask

  // Both resets overlap. With port_first the controller reset begins while
  // the port is in reset, otherwise a port reset begins and ends inside a
  // controller reset and must still run its handshake.
  task automatic nested_reset(input logic port_first);
    wait_aclk($urandom_range(300, 50));
    #1;
    if (port_first) begin
      aresetn = 1'b0;
      port_reset_begin();
      wait_aclk($urandom_range(12, 1));
      reset_point($urandom_range(cclk_period / 2 - 1) | 1);
      ctrl_reset_begin();
      wait_aclk($urandom_range(40, 4));
      #1;
      if (chance(50)) begin
        cresetn = 1'b1;
        wait_aclk($urandom_range(20, 1));
        #1;
        aresetn = 1'b1;
      end else begin
        aresetn = 1'b1;
        wait_aclk($urandom_range(20, 1));
        #1;
        cresetn = 1'b1;
      end
    end else begin
      ctrl_reset_begin();
      wait_aclk($urandom_range(12, 1));
      #1;
      aresetn = 1'b0;
      port_reset_begin();
      wait_aclk($urandom_range(8, 2));
      #1;
      aresetn = 1'b1;
      wait_aclk($urandom_range(40, 4));
      reset_point($urandom_range(cclk_period / 2 - 1) | 1);
      cresetn = 1'b1;
    end
    n_nested_resets++;
    traffic(40);
  endtask

  task automatic wait_handshake_settled(input string what);
    int unsigned guard;
    guard = 0;
    while (reset_busy || reset_wake) begin
      @(posedge aclk);
      if (++guard > 400) fail($sformatf("reset handshake not settled: %s", what));
    end
  endtask

  task automatic wait_wake(input int unsigned bound, input string what);
    int unsigned guard;
    guard = 0;
    while (!reset_wake) begin
      @(posedge aclk);
      if (++guard > bound) fail($sformatf("wake not raised %s with cclk stopped", what));
    end
  endtask

  // The testbench acts as the clock generator: cclk stops while the port is
  // idle, runs again once the wake output rises, and may stop again when the
  // handshake no longer needs it. With a short pulse the port reset ends
  // before cclk runs again.
  task automatic port_reset_clock_stopped(input logic short_pulse);
    repeat (2) @(posedge cclk);
    watch_idle = 1'b1;
    cclk_run = 1'b0;
    wait_aclk($urandom_range(20, 2));
    #1;
    aresetn = 1'b0;
    port_reset_begin();
    wait_wake(4, "by a port reset");
    if (short_pulse) begin
      wait_aclk($urandom_range(6, 2));
      #1;
      aresetn = 1'b1;
    end
    wait_aclk($urandom_range(40, 5));
    if (!reset_wake) fail("wake fell before cclk ran again");
    if (ar_ready || aw_ready || w_ready) fail("port ready with its cclk half not yet reset");
    cclk_run = 1'b1;
    wait_handshake_settled("after cclk ran again");
    if (!short_pulse) begin
      // Parked in reset, so the clock may stop for the rest of the reset.
      repeat (2) @(posedge cclk);
      cclk_run = 1'b0;
      wait_aclk($urandom_range(100, 10));
      #1;
      aresetn = 1'b1;
      wait_wake(8, "by the end of a port reset");
      wait_aclk($urandom_range(40, 5));
      if (ar_ready || aw_ready || w_ready) fail("port ready with its cclk half still in reset");
      cclk_run = 1'b1;
      wait_handshake_settled("after the port reset ended");
    end
    repeat (4) @(posedge cclk);
    watch_idle = 1'b0;
    n_stopped_resets++;
    traffic(40);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // Near the port clock, or at the rates of the lower set points.
    case ($urandom_range(
        3
    ))
      0: cclk_period = $urandom_range(3400, 2800);
      1: cclk_period = 6250;
      2: cclk_period = 12500;
      default: cclk_period = $urandom_range(4000, 2000);
    endcase
    cclk_period = cclk_period & ~32'd3;
    port_deadline = 8'($urandom);
    cfg = make_cfg(1'b0, port_deadline);
    // A general port must ignore RT_LIMIT, so it gets one smaller than most bursts.
    acfg.rt_limit = ReadOnly ? RT_LIMIT_W'(511) : RT_LIMIT_W'($urandom_range(15));
    $display("seed %0d cclk period %0d ps", seed, cclk_period);

    // RESET
    #1;
    aresetn = 1'b0;
    cresetn = 1'b0;
    reset_kick = 1'b0;
    wait_aclk(10);
    #1;
    aresetn = 1'b1;
    cresetn = 1'b1;
    wait (ctrl_ready);

    // COUNTER CLEARS
    // Pulsed at random through the whole run, also across the resets.
    fork
      forever begin
        wait_aclk($urandom_range(3000, 100));
        #1;
        stats_clear = 1'b1;
        @(posedge aclk);
        #1;
        stats_clear = 1'b0;
      end
    join_none

    // RANDOM TRAFFIC
    id_range = 4;
    traffic(PhaseTransactions);
    wait_idle();
    id_range = 64;
    admit_percent = 90;
    r_ready_percent = 95;
    traffic(PhaseTransactions);
    wait_idle();
    admit_percent = 60;
    r_ready_percent = 70;

    // STREAMING RATE
    // Measured over the whole phase, so the start and drain are included.
    streaming = 1'b1;
    valid_percent = 100;
    admit_percent = 100;
    r_ready_percent = 100;
    b_ready_percent = 100;
    traffic(PhaseTransactions / 2);
    wait (reads_to_send == 0 && writes_to_send == 0);
    while (work_pending()) @(posedge aclk);
    streaming = 1'b0;
    wait_idle();
    valid_percent = 70;
    admit_percent = 60;
    r_ready_percent = 70;
    b_ready_percent = 70;

    // OUTSTANDING LIMITS
    // Single beats with R and B held back, so the address limits are reached
    // before the buffers fill.
    single_beat = 1'b1;
    r_ready_percent = 1;
    b_ready_percent = 1;
    traffic(PhaseTransactions / 2);
    wait_idle();
    single_beat = 1'b0;
    r_ready_percent = 70;
    b_ready_percent = 70;
    // At the reduced sizes the crossings fill before MAX_WRITES writes are
    // outstanding, so only the read limit is reached there.
    if (max_reads != ReadLimit || (!ReadOnly && !SmallSizes && max_writes != MAX_WRITES)) begin
      fail($sformatf("limits not reached: %0d reads, %0d writes", max_reads, max_writes));
    end

    // REAL-TIME LIMIT
    if (ReadOnly) begin
      // 64 reads of 16 beats against a limit of 160 with R held back: exactly
      // ten are accepted and the eleventh waits.
      acfg.rt_limit = RT_LIMIT_W'(160);
      rt_len = 16;
      rt_out_max = 0;
      rt_reads_max = 0;
      r_hold = 1'b1;
      traffic(64);
      wait_aclk(3000);
      if (rt_out != 160 || rt_reads_max != 10 || !ar_valid) begin
        fail($sformatf(
             "RT_LIMIT 160: %0d beats and %0d reads accepted, AR waiting %0b",
             rt_out,
             rt_reads_max,
             ar_valid
             ));
      end
      r_hold = 1'b0;
      wait_idle();
      rt_len = 0;

      // Random limits, with bursts no longer than the limit
      for (int i = 0; i < 3; i++) begin
        acfg.rt_limit = RT_LIMIT_W'($urandom_range(511, 16));
        len_cap = acfg.rt_limit;
        r_ready_percent = (i == 0) ? 10 : 70;
        rt_out_max = 0;
        traffic(PhaseTransactions / 2);
        wait_idle();
        $display("RT_LIMIT %0d: most beats out %0d", acfg.rt_limit, rt_out_max);
      end
      r_ready_percent = 70;
      len_cap = 256;

      // Bursts of 16 beats against a limit of 8 with R held back: the first
      // is accepted with nothing out, and the next waits for its last beat.
      acfg.rt_limit = RT_LIMIT_W'(8);
      rt_len = 16;
      rt_out_max = 0;
      rt_reads_max = 0;
      r_hold = 1'b1;
      traffic(6);
      wait_aclk(3000);
      if (rt_out != 16 || rt_reads_max != 1 || !ar_valid) begin
        fail($sformatf(
             "RT_LIMIT 8: %0d beats and %0d reads accepted, AR waiting %0b",
             rt_out,
             rt_reads_max,
             ar_valid
             ));
      end
      r_hold = 1'b0;
      wait_idle();
      rt_len = 0;

      // Small random limits, so that many bursts are longer than the limit
      for (int i = 0; i < 2; i++) begin
        acfg.rt_limit = RT_LIMIT_W'($urandom_range(12, i));
        r_ready_percent = (i == 0) ? 10 : 70;
        rt_out_max = 0;
        traffic(PhaseTransactions / 4);
        wait_idle();
        $display("RT_LIMIT %0d: most beats out %0d", acfg.rt_limit, rt_out_max);
        if (rt_out_max <= acfg.rt_limit) fail("no burst over the limit accepted");
      end
      r_ready_percent = 70;
      acfg.rt_limit   = RT_LIMIT_W'(511);
    end

    // LONG READ LATENCY
    // R is held for more than 2^16 cycles, so LAT_MAX saturates and LAT_SUM
    // takes the whole latency.
    single_beat = 1'b1;
    r_hold = 1'b1;
    traffic(2);
    wait_aclk(70000);
    r_hold = 1'b0;
    wait_idle();
    single_beat = 1'b0;
    if (n_long_latency == 0) fail("no read latency above 65535 cycles");

    // SLOW RESPONSE CHANNELS
    // The R and B crossings fill, so the back end must hold its output.
    r_ready_percent = 8;
    b_ready_percent = 4;
    valid_percent   = 95;
    admit_percent   = 95;
    traffic(PhaseTransactions);
    wait_idle();
    r_ready_percent = 70;
    b_ready_percent = 70;
    valid_percent = 70;
    admit_percent = 60;

    // REGION SWITCHED DURING BURSTS
    zone3_percent = 60;
    id_range = 4;
    toggling = 1'b1;
    traffic(PhaseTransactions);
    fork
      begin
        while (work_pending()) begin
          repeat ($urandom_range(40, 4)) @(posedge cclk);
          zone3_on = !zone3_on;
        end
      end
    join
    wait_idle();
    toggling = 1'b0;
    zone3_on = 1'b0;
    zone3_percent = 10;

    // PORT RESET ALONE
    for (int i = 0; i < ResetRounds; i++) begin
      traffic(PhaseTransactions);
      port_reset();
      wait_idle();
    end

    // CONTROLLER RESET ALONE
    for (int i = 0; i < ResetRounds; i++) begin
      traffic(PhaseTransactions);
      ctrl_reset(i % 2 == 1);
      wait_idle();
    end

    // RESETS AT SIXTEEN CCLK PHASES
    // Full-rate traffic, so that each reset meets waiting offers and busy
    // crossings.
    valid_percent   = 100;
    admit_percent   = 85;
    r_ready_percent = 95;
    b_ready_percent = 95;
    for (int i = 0; i < ResetPhases; i++) begin
      traffic(PhaseTransactions / 4);
      port_reset(((i * cclk_period) / ResetPhases) | 1);
      wait_idle();
    end
    for (int i = 0; i < 2 * ResetPhases; i++) begin
      traffic(PhaseTransactions / 4);
      ctrl_reset(1'b0, (((i / 2) * cclk_period) / ResetPhases) | 1, i % 2 == 1);
      wait_idle();
    end

    // CONTROLLER RESETS AT A RESPONSE PUSH
    r_ready_percent = 100;
    b_ready_percent = 100;
    for (int i = 0; i < 2 * ResetPhases; i++) begin
      response_pick = !ReadOnly && (i % 2 == 1);
      traffic(PhaseTransactions / 4);
      ctrl_reset(1'b0, AtResponse);
      wait_idle();
    end
    r_ready_percent = 95;
    b_ready_percent = 95;

    // ADDRESS ON THE THIRD EDGE OF A CONTROLLER RESET
    // The late notice needs the metastability build, so other builds run
    // the in-time case only.
    for (int i = 0; i < 8; i++) begin
      traffic(PhaseTransactions / 8);
      wait_idle();
      ctrl_reset_third_edge(NoticeSlip != 0 && i % 2 == 1);
    end

    // OVERLAPPING RESETS
    for (int i = 0; i < 6; i++) begin
      traffic(PhaseTransactions / 4);
      nested_reset(i % 2 == 0);
      wait_idle();
    end
    valid_percent   = 70;
    admit_percent   = 60;
    r_ready_percent = 70;
    b_ready_percent = 70;

    // PORT RESET WITH CCLK STOPPED
    for (int i = 0; i < 4; i++) begin
      port_reset_clock_stopped(i % 2 == 1);
      wait_idle();
    end

    // RANDOM TRAFFIC AFTER THE RESETS
    traffic(PhaseTransactions);
    wait_idle();

    $display("R beats okay %0d, region SLVERR %0d, flush SLVERR %0d, read error SLVERR %0d",
             n_r_okay, n_r_region, n_r_flush, n_r_phy_err);
    $display("B okay %0d, region SLVERR %0d, flush SLVERR %0d", n_b_okay, n_b_slverr, n_b_flush);
    $display("admitted reads %0d, writes %0d, interleaved R beats %0d, mixed bursts %0d",
             n_rd_admit, n_wr_admit, n_interleave, n_mixed);
    $display(
        "port resets %0d (with held reads %0d), controller resets %0d, first-cycle accesses %0d",
        n_port_resets, n_held_returns, n_ctrl_resets, n_first_cycle);
    $display("controller resets answered with cclk stopped %0d", n_flush_in_reset);
    $display("overlapping resets %0d, port resets with cclk stopped %0d, short controller resets %0d",
             n_nested_resets, n_stopped_resets, n_short_resets);
    $display("admitted after a port reset: reads %0d, writes %0d, waiting offers %0d",
             n_late_reads, n_late_writes, n_late_held);
    $display("responses pushed in the edge of a controller reset: R %0d, B %0d", n_edge_r_beats,
             n_edge_b_beats);
    $display("taken on aclk edge 1, 2, 3 of a controller reset: AR %0d %0d %0d, AW %0d %0d %0d",
             n_window_ar[1], n_window_ar[2], n_window_ar[3], n_window_aw[1], n_window_aw[2],
             n_window_aw[3]);
    $display("third-edge cases: notice late %0d, in time %0d", n_third_late, n_third_nominal);
    $display("most outstanding reads %0d, writes %0d", max_reads, max_writes);
    $display("counter checks %0d, clears %0d, reads over 65535 cycles %0d", n_counter_checks,
             n_clears, n_long_latency);
    $display("streaming: %0d R beats and %0d W beats in %0d aclk cycles, cclk period %0d ps",
             stream_r_beats, stream_w_beats, stream_cycles, cclk_period);

    // The scenarios must have happened, or the run proves nothing.
    if (n_r_okay == 0 || n_r_region == 0 || n_r_flush == 0 || n_interleave == 0 || n_mixed == 0
        || n_held_returns == 0 || n_flush_in_reset == 0 || n_clears == 0
        || n_counter_checks == 0 || n_late_reads == 0 || n_edge_r_beats == 0
        || n_third_nominal == 0 || (NoticeSlip != 0 && n_third_late == 0)) begin
      fail("a scenario of the test did not occur");
    end
    if (!ReadOnly && (n_b_okay == 0 || n_b_slverr == 0 || n_b_flush == 0 || n_wr_admit == 0
        || n_edge_b_beats == 0)) begin
      fail("a write scenario of the test did not occur");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
