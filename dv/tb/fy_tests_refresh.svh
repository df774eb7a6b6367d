// SWITCH AT THE EDGE OF THE SUPPORTED RANGE
// The programmed waits of one switch span exactly 14 refresh intervals, the
// most the settle rule supports, and the credit of channel 0 is at its
// postpone limit when the switch is requested. Hold mode switches from SP0
// to SP2 with REFCFG.SETTLE at +6, drain mode from SP0 to SP1 with SETTLE at
// -8. The device models check every refresh deadline and the postpone limit
// in absolute time through the switch. Before the switch, writes just
// outside the legal ranges of SETTLE and of the timing table must be refused.
class fy_test_switch_refedge extends fy_test_switch_reflimit;
  localparam logic [31:0] MrwValid = 32'h8000_0000;
  localparam logic [31:0] MrwAfter = 32'h4000_0000;

  int origin;
  int target;
  int settle;

  function new(fy_tb_env env, bit drain);
    super.new(env, drain);
    origin = 0;
    target = drain ? 1 : 2;
    settle = drain ? -8 : 6;
  endfunction

  static function logic [31:0] mrw_entry(int mr_addr, int mr_data, int delay, bit after);
    return MrwValid | (after ? MrwAfter : 32'h0) | {8'h0, 8'(delay), 8'(mr_data), 8'(mr_addr)};
  endfunction

  static function logic [11:0] timing_addr(int sp, int field);
    return REG_TIMING_BASE + 12'(sp * 'h80 + 4 * field);
  endfunction

  // TABLES
  // The two entries before the clock change in the tables of SP1 and SP2
  // fill Na of a switch from SP0 to exactly 7 intervals:
  // 6 + (4 + 5 + 255 + 4) + (4 + 5 + 243 + 4) + 16 = 7 * 78.
  // Nb is 7 as well. At SP2 tXSR + 16 is exactly 7 tREFIpb (117 + 16 = 7 * 19),
  // the most the registers accept, and at SP1 tXSR and the AFTER entry fill
  // it (200 + (2 + 3 + 48 + 4) + 16 = 7 * 39).
  function void edge_timing();
    env.dev_cfg.timing[2].t_xsr = 117;
    env.dev_cfg.timing[1].t_xsr = 200;
  endfunction

  task edge_mrw_tables();
    logic [11:0] sp1;
    logic [11:0] sp2;
    sp1 = REG_MRW_BASE + 12'h040;
    sp2 = REG_MRW_BASE + 12'h080;
    env.reg_write(sp2, mrw_entry(env.dev_cfg.fsp_mr_addr, 2, 255, 0));
    env.reg_write(sp2 + 12'h4, mrw_entry('h20, 'h5A, 243, 0));
    env.reg_write(sp1, mrw_entry(env.dev_cfg.fsp_mr_addr, 1, 255, 0));
    env.reg_write(sp1 + 12'h4, mrw_entry('h20, 'h5A, 243, 0));
    env.reg_write(sp1 + 12'h8, mrw_entry('h21, 'h33, 48, 1));
  endtask

  // Writes just outside the legal ranges, each refused and without effect.
  task refused_writes();
    logic [31:0] value;
    logic [11:0] addr;
    logic [31:0] written;
    logic [31:0] kept;
    bit settle_error;
    bit table_error;

    env.reg_write(REG_REFCFG, 32'(5'(settle)));
    written = drain ? 32'd23 : 32'd7;  // SETTLE -9 or +7
    env.apb.write(REG_REFCFG, written, settle_error);
    env.reg_read(REG_REFCFG, value);
    if (!settle_error || value[4:0] !== 5'(settle)) begin
      fy_tb_log::error("switch-refedge", $sformatf(
                       "REFCFG write %0d over SETTLE %0d: PSLVERR %0b, reads %08h after it",
                       written, settle, settle_error, value));
    end

    // Hold: tXSR of SP2 one above 7 tREFIpb - 16. Drain: tREFIpb of SP1 one
    // below (tXSR + 16) / 7, rounded up.
    if (!drain) begin
      addr = timing_addr(2, 18);
      written = 32'd118;
      kept = 32'd117;
    end else begin
      addr = timing_addr(1, 20);
      written = 32'd30;
      kept = 32'd39;
    end
    env.apb.write(addr, written, table_error);
    env.reg_read(addr, value);
    if (!table_error || value !== kept) begin
      fy_tb_log::error("switch-refedge", $sformatf(
                       "timing write %0d to %03h: PSLVERR %0b, reads %0d after it, expected %0d",
                       written, addr, table_error, value, kept));
    end
    figure("switch-refedge", $sformatf(
           "%s: REFCFG write %0d with PSLVERR %0b, timing write %0d to %03h with PSLVERR %0b and %0d read back",
           mode_name(), drain ? 23 : 7, settle_error, written, addr, table_error, value));
  endtask

  function string mode_name();
    return drain ? "drain" : "hold";
  endfunction

  // Write backlog past WR_HIGH and eight refreshes owed on channel 0, as in
  // the postpone-limit switch test.
  task reach_limit(output real owed_at_request, output int unsigned w_beats, output longint waited);
    int unsigned wr_before;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int row = 0; row < int'(read_rows); row++) begin
        env.fill({16'(16'h0C00 + row), 2'(bank), 5'd0, 1'b0, 2'(bank >> 2), 6'h0}, 64);
      end
    end
    env.reg_write(REG_URGENCY, {16'd8, 8'h0, 8'd4});
    set_port_reg(env.num_ports - 1, REG_PORT_DEADLINE, 32'd1);

    flood_txns.delete();
    flood_beats_done = 0;
    wr_before = env.device[0].n_wr;
    for (int port = 0; port < env.num_ports - 1; port++) flood(port);
    urgent_reader(env.num_ports - 1);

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
      if (env.device[0].refresh_owed >= 8.0 && w_beats >= 48) break;
      wait_cycles(4);
      waited += 4;
    end
    owed_at_request = env.device[0].refresh_owed;
  endtask

  virtual task body();
    real owed_at_request;
    int unsigned w_beats;
    longint waited;
    int unsigned refresh_before[NUM_CHANNELS];
    edge_timing();
    env.bringup();
    start_monitor();
    saturate_ports();
    set_drain(drain);
    edge_mrw_tables();
    refused_writes();

    reach_limit(owed_at_request, w_beats, waited);
    if (owed_at_request < 8.0) begin
      fy_tb_log::error("switch-refedge", $sformatf(
                       "refresh owed reached only %0.2f of 8 in %0d cycles", owed_at_request,
                       waited));
    end
    if (w_beats < 48) begin
      fy_tb_log::error("switch-refedge", $sformatf(
                       "only %0d write beats waiting at the switch request", w_beats));
    end

    // Most owed from the request on
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      env.device[ch].refresh_owed_max = env.device[ch].refresh_owed;
      refresh_before[ch] = env.device[ch].n_ref;
    end
    switch_to(target);
    wait_cycles(2000);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      figure("switch-refedge", $sformatf(
             "%s SP%0d to SP%0d, SETTLE %0d, waits spanning 14 intervals: channel %0d owed %0.2f at the request, at most %0.2f from then until 2000 cycles after the switch (limit 8 plus the interval not yet counted), %0d refreshes",
             mode_name(), origin, target, settle, ch,
             ch == 0 ? owed_at_request : env.device[ch].refresh_owed_max,
             env.device[ch].refresh_owed_max, env.device[ch].n_ref - refresh_before[ch]));
    end
    end_streams();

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

// POWER-DOWN RE-ENTRY WITH ROWS LEFT OPEN
// A burst of writes and reads leaves rows open in every bank group of both
// channels, and the ports then stay idle for 64 refresh intervals, twice, at
// one set point with PD_IDLE at two tREFIpb. The idle count is not restarted
// by refresh, so each channel must close its banks at PD_IDLE / 2, enter
// power-down and come back to it after every refresh without a new PD_IDLE
// wait.
//
// The share of each idle period a channel must spend in power-down follows
// from the rule. Once in power-down a channel leaves at most once per
// tREFIpb, for tXP, the cycle of the REFpb and the issue latency, for which
// we allow 6 cycles. The PD_IDLE wait of two intervals and the PREAB take
// less than three of the 64 intervals. At the reset tables that is
// 1 - 9/39 - 3/64 = 0.72 at SP1 and 1 - 8/19 - 3/64 = 0.53 at SP2.
class fy_test_pd_idle extends fy_test_feature;
  int sp;
  int unsigned intervals = 64;
  int unsigned rounds = 2;
  int unsigned exit_latency = 6;  // cycles per exit beyond tXP and the REFpb
  real min_fraction;
  logic [AXI_ADDR_W-1:0] blocks[$];

  // Per channel, over the current idle window
  bit window_on[NUM_CHANNELS];
  longint window_cycles[NUM_CHANNELS];
  longint pd_cycles[NUM_CHANNELS];
  int unsigned open_at_last_column[NUM_CHANNELS];
  int unsigned preab_before_pde[NUM_CHANNELS];
  int unsigned pde_seen[NUM_CHANNELS];
  int unsigned pdx_seen[NUM_CHANNELS];
  int unsigned refresh_seen[NUM_CHANNELS];
  longint pdx_at[NUM_CHANNELS];
  longint reentry_max[NUM_CHANNELS];
  real owed_at_pdx_max[NUM_CHANNELS];

  function new(fy_tb_env env, int sp);
    super.new(env);
    this.sp = sp;
    min_checked = 64;
  endfunction

  function void reset_window(int ch);
    window_cycles[ch] = 0;
    pd_cycles[ch] = 0;
    preab_before_pde[ch] = 0;
    pde_seen[ch] = 0;
    pdx_seen[ch] = 0;
    refresh_seen[ch] = 0;
    pdx_at[ch] = -1;
    reentry_max[ch] = -1;
    owed_at_pdx_max[ch] = -100.0;
  endfunction

  function int unsigned open_banks(fy_device dev);
    int unsigned n;
    n = 0;
    for (int b = 0; b < NUM_BANKS; b++) if (dev.bank_open[b]) n++;
    return n;
  endfunction

  function void idle_edge(int ch);
    fy_device dev;
    longint c;
    dev = env.device[ch];
    c = dev.cycle;
    if (dev.last_rd == c || dev.last_wr == c) begin
      open_at_last_column[ch] = open_banks(dev);
      if (window_on[ch]) begin
        fy_tb_log::error("pd-idle", $sformatf(
                         "channel %0d column command in cycle %0d of an idle period", ch, c));
      end
    end
    if (!window_on[ch]) return;

    window_cycles[ch]++;
    if (dev.power_down) pd_cycles[ch]++;
    if (dev.last_refpb == c || dev.last_refab == c) refresh_seen[ch]++;
    if (dev.last_preab == c && pde_seen[ch] == 0) preab_before_pde[ch]++;
    if (dev.last_pde == c) begin
      pde_seen[ch]++;
      if (open_banks(dev) != 0) begin
        fy_tb_log::error("pd-idle", $sformatf(
                         "channel %0d PDE in cycle %0d with %0d banks open", ch, c, open_banks(dev)));
      end
      if (pdx_at[ch] >= 0 && c - pdx_at[ch] > reentry_max[ch]) reentry_max[ch] = c - pdx_at[ch];
      pdx_at[ch] = -1;
    end
    if (dev.last_pdx == c) begin
      pdx_seen[ch]++;
      pdx_at[ch] = c;
      if (dev.refresh_owed > owed_at_pdx_max[ch]) owed_at_pdx_max[ch] = dev.refresh_owed;
    end
  endfunction

  task start_idle_watch();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      automatic int c = ch;
      window_on[c] = 0;
      open_at_last_column[c] = 0;
      reset_window(c);
      fork
        forever begin
          @(env.device[c].edge_done);
          idle_edge(c);
        end
      join_none
    end
  endtask

  // Writes to a fresh row of every bank of both channels, then reads of
  // half of them, so rows stay open when the ports go idle.
  task burst(int round);
    fy_axi_txn txn;
    logic [AXI_ADDR_W-1:0] addr;
    for (int k = 0; k < 32; k++) begin
      addr = block_addr(k % 2, k / 2, 32 + 4 * round + k % 3);
      blocks.push_back(addr);
      txn = new();
      txn.write = 1;
      txn.id = AXI_ID_W'(k % 8);
      txn.addr = addr;
      txn.len = 1;
      txn.fill_payload(0);
      env.master[env.writer(k % env.num_ports)].submit(txn);
    end
    env.wait_all_idle();
    for (int k = 0; k < 32; k += 2) env.read_block(k % env.num_ports, blocks[$-k], txn, 6'(k % 8), 0);
    env.wait_all_idle();
  endtask

  task idle_period(int round);
    int unsigned refi;
    real fraction;
    refi = int'(env.dev_cfg.timing[sp].t_refipb);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      reset_window(ch);
      window_on[ch] = 1;
    end
    wait_cycles(longint'(intervals) * longint'(refi));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) window_on[ch] = 0;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      fraction = window_cycles[ch] == 0 ? 0.0 : real'(pd_cycles[ch]) / real'(window_cycles[ch]);
      figure($sformatf("pd-idle-sp%0d", sp), $sformatf(
             "round %0d channel %0d: %0d banks open at the last column command, %0d of %0d cycles in power-down (%0.3f, at least %0.2f), PREAB before the first PDE %0d, PDE %0d, PDX %0d, refreshes %0d, longest PDX to PDE %0d cycles (PD_IDLE %0d), most owed at a PDX %0.2f",
             round, ch, open_at_last_column[ch], pd_cycles[ch], window_cycles[ch], fraction,
             min_fraction, preab_before_pde[ch], pde_seen[ch], pdx_seen[ch], refresh_seen[ch],
             reentry_max[ch], pd_idle, owed_at_pdx_max[ch]));
      if (open_at_last_column[ch] == 0) begin
        fy_tb_log::error("pd-idle", $sformatf(
                         "channel %0d had no open bank when the traffic ended", ch));
      end
      if (fraction < min_fraction) begin
        fy_tb_log::error("pd-idle", $sformatf(
                         "channel %0d in power-down for %0.3f of %0d idle intervals at SP%0d, below %0.2f",
                         ch, fraction, intervals, sp, min_fraction));
      end
      if (open_at_last_column[ch] != 0 && pde_seen[ch] != 0 && preab_before_pde[ch] == 0) begin
        fy_tb_log::error("pd-idle", $sformatf(
                         "channel %0d entered power-down with rows left open but no PREAB", ch));
      end
      if (reentry_max[ch] >= longint'(pd_idle)) begin
        fy_tb_log::error("pd-idle", $sformatf(
                         "channel %0d took %0d cycles from PDX back to PDE, PD_IDLE %0d",
                         ch, reentry_max[ch], pd_idle));
      end
      // One owed at the exit, plus the interval the credit has not yet counted
      if (owed_at_pdx_max[ch] > 2.0) begin
        fy_tb_log::error("pd-idle", $sformatf(
                         "channel %0d left power-down with %0.2f refreshes owed", ch,
                         owed_at_pdx_max[ch]));
      end
    end
  endtask

  virtual task body();
    fy_axi_txn txn;
    env.bringup();
    start_monitor();
    start_power_watch();
    start_idle_watch();
    if (sp != 0) switch_to(sp);
    pd_idle = 2 * int'(env.dev_cfg.timing[sp].t_refipb);
    min_fraction = 1.0 - real'(int'(env.dev_cfg.timing[sp].t_xp) + 1 + int'(exit_latency)) /
        real'(env.dev_cfg.timing[sp].t_refipb) - 3.0 / real'(intervals);
    env.reg_write(REG_PD_IDLE, pd_idle);

    for (int round = 0; round < int'(rounds); round++) begin
      burst(round);
      idle_period(round);
    end

    // Read back with power-down off
    env.reg_write(REG_PD_IDLE, 0);
    pd_idle = 0;
    foreach (blocks[k]) env.read_block((k + 1) % env.num_ports, blocks[k], txn, 6'h13, 0);
    env.wait_all_idle();
  endtask
endclass

// REFRESH TEST SELECTION
function automatic fy_test fy_make_refresh_test(string name, fy_tb_env env);
  fy_test_switch_refedge refedge;
  fy_test_pd_idle pd_idle;
  case (name)
    "switch-refedge-hold": begin
      refedge = new(env, 0);
      return refedge;
    end
    "switch-refedge-drain": begin
      refedge = new(env, 1);
      return refedge;
    end
    "pd-idle-sp1": begin
      pd_idle = new(env, 1);
      return pd_idle;
    end
    "pd-idle-sp2": begin
      pd_idle = new(env, 2);
      return pd_idle;
    end
    default: return null;
  endcase
endfunction
