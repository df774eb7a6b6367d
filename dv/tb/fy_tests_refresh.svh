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
  fy_test_pd_idle pd_idle;
  case (name)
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
