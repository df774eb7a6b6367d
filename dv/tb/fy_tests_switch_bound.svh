// SWITCH AT THE EDGE OF THE SUPPORTED RANGE
// The programmed waits of one switch span exactly 14 refresh intervals by
// the settle rule, and the credit of channel 0 is at its postpone limit when
// the switch is requested. Hold mode switches from SP0 to SP2 with
// REFCFG.SETTLE at +6, drain mode from SP0 to SP1 with SETTLE at -8. The
// same switch is first requested with one MRW delay a cycle longer, which
// takes it to 15 intervals, under the same load, and must be refused. The
// refused request comes first because a completed switch counts its partial
// interval at SRE as a whole one, after which the device model no longer
// sees a full eight owed. The switch at the bound then passes and clears
// STATUS.SWITCH_REFUSED. The device models check every refresh deadline and
// the postpone limit in absolute time throughout. Before the first request,
// writes just outside the legal ranges of SETTLE and of the timing table
// must be refused.
class fy_test_switch_refedge extends fy_test_switch_reflimit;
  localparam logic [31:0] MrwValid = 32'h8000_0000;
  localparam logic [31:0] MrwAfter = 32'h4000_0000;
  localparam logic [11:0] RegIntStatus = 12'h00C;
  localparam logic [11:0] RegIntEnable = 12'h010;
  localparam logic [31:0] StatusRefused = 32'h400;
  localparam logic [31:0] IntSwitchDone = 32'h01;
  localparam logic [31:0] IntRefused = 32'h10;

  int origin;
  int target;
  int settle;
  fy_mrw_words_t mrw_words[NUM_SP];
  fy_switch_refusal refusal;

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

  function string mode_name();
    return fy_switch_bound::pick(drain, "drain", "hold");
  endfunction

  // TABLES
  // W at SP0 is tRFCab (68), tRP is 6 and tMRW + tMRD is 9, so the two
  // entries before the clock change give Na = 7 exactly:
  // 68 + 6 + (9 + 255) + (9 + 196) + 3 = 546 = 7 * 78.
  // Hold: tXSR 130 at SP2 gives Nb = 7, as 130 + 3 = 7 * 19 is the most the
  // registers accept. Drain: at SP1 tXSR 200 and one AFTER entry with
  // tMRW + tMRD = 5 fill it, 200 + (5 + 65) + 3 = 7 * 39.
  // One cycle past: hold takes the second delay before the change to 197
  // (Na 8), drain the AFTER delay to 66 (Nb 8).
  function void edge_timing();
    env.dev_cfg.timing[target].t_xsr = drain ? 200 : 130;
  endfunction

  task write_mrw(int sp, int k, logic [31:0] word);
    env.reg_write(REG_MRW_BASE + 12'(sp * 'h40 + 4 * k), word);
    mrw_words[sp][k] = word;
  endtask

  task edge_mrw_tables();
    // The entry env.program_mrw wrote to every table
    for (int sp = 0; sp < NUM_SP; sp++) begin
      foreach (mrw_words[sp][k]) mrw_words[sp][k] = '0;
      mrw_words[sp][0] = mrw_entry(env.dev_cfg.fsp_mr_addr, sp, 4, 0);
    end
    write_mrw(target, 0, mrw_entry(env.dev_cfg.fsp_mr_addr, target, 255, 0));
    write_mrw(target, 1, mrw_entry('h20, 'h5A, 196, 0));
    edge_delay(0);
  endtask

  task edge_delay(bit past);
    if (drain) write_mrw(target, 2, mrw_entry('h21, 'h33, past ? 66 : 65, 1));
    else write_mrw(target, 1, mrw_entry('h20, 'h5A, past ? 197 : 196, 0));
  endtask

  // Span of a switch by the testbench rule, which must be what the tables
  // above were built for.
  function int unsigned span(int a, int b);
    return fy_switch_bound::span(env.dev_cfg.timing[a], env.dev_cfg.timing[b], mrw_words[b]);
  endfunction

  function void expect_span(int a, int b, int unsigned low, int unsigned high);
    int unsigned n;
    n = span(a, b);
    fy_tb_log::info("switch-refedge", $sformatf(
                    "SP%0d to SP%0d spans %0d + %0d refresh intervals", a, b,
                    fy_switch_bound::intervals_before(env.dev_cfg.timing[a], mrw_words[b]),
                    fy_switch_bound::intervals_after(env.dev_cfg.timing[b], mrw_words[b])));
    if (n < low || n > high) begin
      fy_tb_log::error("switch-refedge", $sformatf(
                       "tables give SP%0d to SP%0d a span of %0d intervals, built for %0d to %0d",
                       a, b, n, low, high));
    end
  endfunction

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

    // Hold: tXSR of SP2 one above 7 tREFIpb - 3. Drain: tREFIpb of SP1 one
    // below (tXSR + 3) / 7, which is first accepted exactly at 29.
    if (!drain) begin
      addr = timing_addr(2, 18);
      written = 32'd131;
      kept = 32'd130;
    end else begin
      addr = timing_addr(1, 20);
      written = 32'd28;
      kept = 32'd39;
      env.reg_write(addr, 32'd29);
      env.reg_read(addr, value);
      if (value !== 32'd29) begin
        fy_tb_log::error("switch-refedge", $sformatf(
                         "tREFIpb 29 with tXSR 200 at SP1 reads %0d", value));
      end
      env.reg_write(addr, 32'd39);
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

  // Rows the urgent reader uses, written once so every read is checked.
  task prefill();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int row = 0; row < int'(read_rows); row++) begin
        env.fill({16'(16'h0C00 + row), 2'(bank), 5'd0, 1'b0, 2'(bank >> 2), 6'h0}, 64);
      end
    end
  endtask

  // Write backlog past WR_HIGH and eight refreshes owed on channel 0, as in
  // the postpone-limit switch test.
  task reach_limit(output real owed_at_request, output int unsigned w_beats, output longint waited);
    int unsigned wr_before;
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
    end
  endtask

  function void owed_figure(string what, real owed_at_request, int unsigned refresh_before[NUM_CHANNELS]);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      figure("switch-refedge", $sformatf(
             "%s SP%0d to SP%0d, SETTLE %0d, %s: channel %0d owed %0.2f at the request, at most %0.2f from then until 2000 cycles after it (limit 8 plus the interval not yet counted), %0d refreshes",
             mode_name(), origin, target, settle, what, ch,
             ch == 0 ? owed_at_request : env.device[ch].refresh_owed_max,
             env.device[ch].refresh_owed_max, env.device[ch].n_ref - refresh_before[ch]));
    end
  endfunction

  // Switch at the bound, requested at the postpone limit. It must pass and
  // clear STATUS.SWITCH_REFUSED.
  task switch_at_bound();
    real owed_at_request;
    int unsigned w_beats;
    longint waited;
    int unsigned refresh_before[NUM_CHANNELS];
    logic [31:0] status;
    logic [31:0] int_status;
    reach_limit(owed_at_request, w_beats, waited);
    foreach (refresh_before[ch]) refresh_before[ch] = env.device[ch].n_ref;
    env.reg_write(RegIntStatus, IntSwitchDone | IntRefused);
    switch_to(target);
    wait_cycles(2000);
    owed_figure("waits spanning 14 intervals", owed_at_request, refresh_before);
    env.reg_read(REG_STATUS, status);
    env.reg_read(RegIntStatus, int_status);
    if ((status & StatusRefused) != 0 || (int_status & IntRefused) != 0 ||
        (int_status & IntSwitchDone) == 0) begin
      fy_tb_log::error("switch-refedge", $sformatf(
                       "switch at the bound after a refused one: STATUS %08h, INT_STATUS %08h",
                       status, int_status));
    end
    end_streams();
  endtask

  // The same switch one cycle past the bound, requested at the postpone
  // limit. It must be refused while the traffic goes on.
  task switch_past_bound();
    real owed_at_request;
    int unsigned w_beats;
    longint waited;
    int unsigned refresh_before[NUM_CHANNELS];
    bit clean;
    reach_limit(owed_at_request, w_beats, waited);
    foreach (refresh_before[ch]) refresh_before[ch] = env.device[ch].n_ref;
    refusal.request("switch-refedge", origin, target, 1, 1, 1, clean);
    owed_figure("waits spanning 15 intervals, refused", owed_at_request, refresh_before);
    figure("switch-refedge", $sformatf(
           "%s: switch one cycle past the bound %s", mode_name(),
           fy_switch_bound::pick(clean, "refused with nothing issued", "not refused cleanly")));
    end_streams();
  endtask

  virtual task body();
    edge_timing();
    env.bringup();
    start_monitor();
    refusal = new(env);
    refusal.start();
    saturate_ports();
    set_drain(drain);
    edge_mrw_tables();
    refused_writes();
    env.reg_write(RegIntEnable, IntRefused);
    prefill();

    edge_delay(1);
    expect_span(origin, target, fy_switch_bound::Supported + 1, fy_switch_bound::Supported + 1);
    switch_past_bound();

    edge_delay(0);
    expect_span(origin, target, fy_switch_bound::Supported, fy_switch_bound::Supported);
    switch_at_bound();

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

// REFUSED SWITCHES
// Background traffic runs on every port while a software switch from SP0 to
// SP2 is requested one cycle past the bound, with four MRW entries before
// the clock change: 68 + 6 + 4 * 9 + (255 + 255 + 255 + 59) + 3 = 937, one
// cycle over 12 tREFIpb at SP0, gives Na = 13, and tXSR 18 + 3 at SP2 gives
// Nb = 2. The refusal must raise both refused bits and leave everything
// else as it was. INT_STATUS.SWITCH_REFUSED is then cleared by its own 1
// only, irq_o follows INT_ENABLE, and STATUS.SWITCH_REFUSED stays set over
// a command to the active set point and a self-refresh entry until a legal
// switch passes. An automatic step-down from SP0 to an SP1 table one cycle
// past the bound (Na 14, Nb 1) is refused the same way, again in the next
// window over the threshold, and is dropped. Timing writes around
// tXSR + 3 = 7 tREFIpb check the register rule on the way.
class fy_test_switch_refused extends fy_test_feature;
  localparam logic [31:0] StatusRefused = 32'h400;
  localparam logic [31:0] IntRefused = 32'h10;
  localparam int TxsrField = 18;
  localparam int RefiField = 20;
  localparam int EntryFields = 8;
  localparam int EntryField[EntryFields] = '{1, 2, 3, 4, 11, 12, 13, 16};

  logic [AXI_ADDR_W-1:0] pages[$];
  logic [AXI_ADDR_W-1:0] error_blocks[$];
  bit traffic_done;
  int unsigned error_reads;
  int unsigned table_checks;
  fy_mrw_words_t mrw_words[NUM_SP];
  fy_switch_refusal refusal;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 200;
    error_reads = 0;
    table_checks = 0;
  endfunction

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
    env.wait_all_idle();
  endtask

  static function logic [11:0] timing_addr(int sp, int field);
    return REG_TIMING_BASE + 12'(sp * 'h80 + 4 * field);
  endfunction

  task write_mrw(int sp, int k, logic [31:0] word);
    env.reg_write(REG_MRW_BASE + 12'(sp * 'h40 + 4 * k), word);
    mrw_words[sp][k] = word;
  endtask

  // The set point entry and three more, all before the clock change
  task long_table(int sp, int last_delay);
    write_mrw(sp, 0, fy_test_switch_refedge::mrw_entry(env.dev_cfg.fsp_mr_addr, sp, 255, 0));
    write_mrw(sp, 1, fy_test_switch_refedge::mrw_entry('h20, 'h11, 255, 0));
    write_mrw(sp, 2, fy_test_switch_refedge::mrw_entry('h21, 'h22, 255, 0));
    write_mrw(sp, 3, fy_test_switch_refedge::mrw_entry('h22, 'h33, last_delay, 0));
  endtask

  task short_table(int sp);
    write_mrw(sp, 0, fy_test_switch_refedge::mrw_entry(env.dev_cfg.fsp_mr_addr, sp, 4, 0));
    for (int k = 1; k < 4; k++) write_mrw(sp, k, '0);
  endtask

  function int unsigned span(int a, int b);
    return fy_switch_bound::span(env.dev_cfg.timing[a], env.dev_cfg.timing[b], mrw_words[b]);
  endfunction

  function void expect_span(int a, int b, int unsigned low, int unsigned high);
    int unsigned n;
    n = span(a, b);
    if (n < low || n > high) begin
      fy_tb_log::error("switch-refused", $sformatf(
                       "tables give SP%0d to SP%0d a span of %0d intervals, built for %0d to %0d",
                       a, b, n, low, high));
    end
  endfunction

  // REGISTER RULE
  // One timing write and the value read back after it.
  task table_write(int sp, int field, int unsigned value, bit refuse);
    logic [31:0] old_value;
    logic [31:0] new_value;
    bit slverr;
    env.reg_read(timing_addr(sp, field), old_value);
    env.apb.write(timing_addr(sp, field), 32'(value), slverr);
    env.reg_read(timing_addr(sp, field), new_value);
    table_checks++;
    if (slverr != refuse || (refuse && new_value !== old_value) ||
        (!refuse && new_value !== 32'(value))) begin
      fy_tb_log::error("switch-refused", $sformatf(
                       "SP%0d timing register %0d write %0d: PSLVERR %0b, expected %0b, reads %0d after it, %0d before",
                       sp, field, value, slverr, refuse, new_value, old_value));
    end
  endtask

  // tRP and the self-refresh entry waits (tRAS, tRTP, tWR, tRFCpb, tRFCab,
  // tpbR2pbR, tXP) of one table, set to one value or back to saved ones
  task entry_waits(int sp, int unsigned value, inout logic [31:0] saved[EntryFields]);
    foreach (EntryField[k]) begin
      if (value == 0) begin
        table_write(sp, EntryField[k], saved[k], 0);
      end else begin
        env.reg_read(timing_addr(sp, EntryField[k]), saved[k]);
        table_write(sp, EntryField[k], value, 0);
      end
    end
  endtask

  // SP2 at the reset tREFIpb of 19 takes tXSR up to 130, and with tXSR 130
  // tREFIpb down to 19. With its reset waits SP1 refuses tREFIpb 1 under
  // the self-refresh entry rule (tRFCab 34 + tRP 3 + 3 > 7), and with tRP
  // and those waits at 1 it takes tREFIpb 1 and tXSR up to 4, and a tXSR of
  // 0 counts as 1. A tREFIpb of 0 is always refused. Both tables end at
  // their reset values, which the device model keeps.
  task register_rule();
    logic [31:0] saved[EntryFields];
    table_write(2, TxsrField, 130, 0);
    table_write(2, TxsrField, 131, 1);
    table_write(2, RefiField, 18, 1);
    table_write(2, RefiField, 20, 0);
    table_write(2, RefiField, 19, 0);
    table_write(2, RefiField, 0, 1);
    table_write(2, TxsrField, 18, 0);

    table_write(1, TxsrField, 4, 0);
    table_write(1, RefiField, 1, 1);
    entry_waits(1, 1, saved);
    table_write(1, RefiField, 1, 0);
    table_write(1, TxsrField, 5, 1);
    table_write(1, TxsrField, 0, 0);
    table_write(1, RefiField, 0, 1);
    table_write(1, RefiField, 39, 0);
    entry_waits(1, 0, saved);
    table_write(1, TxsrField, 35, 0);
    figure("switch-refused", $sformatf(
           "%0d timing writes around tXSR + 3 = 7 tREFIpb, each with the expected PSLVERR and read-back",
           table_checks));
  endtask

  task read_int(output logic [31:0] value);
    env.reg_read(REG_INT_STATUS, value);
  endtask

  task expect_refused_bits(string when, bit int_set, bit status_set, bit irq_high);
    logic [31:0] status;
    logic [31:0] int_status;
    #100ns;
    read_status(status);
    read_int(int_status);
    if (((int_status & IntRefused) != 0) != int_set || ((status & StatusRefused) != 0) != status_set
        || env.apb_vif.irq !== irq_high) begin
      fy_tb_log::error("switch-refused", $sformatf(
                       "%s: INT_STATUS %08h, STATUS %08h, irq_o %b, expected SWITCH_REFUSED %0b and %0b, irq_o %0b",
                       when, int_status, status, env.apb_vif.irq, int_set, status_set, irq_high));
    end
  endtask

  // INT_STATUS.SWITCH_REFUSED is cleared by writing 1 to bit 4 and by no
  // other write, and STATUS.SWITCH_REFUSED does not follow it.
  task write_one_to_clear();
    env.reg_write(REG_INT_ENABLE, IntRefused);
    expect_refused_bits("enabled", 1, 1, 1);
    clear_int(0);
    expect_refused_bits("after writing 0", 1, 1, 1);
    clear_int(INT_SWITCH_DONE | INT_STEP_DOWN | INT_INIT_DONE | INT_CMD_REFUSED);
    expect_refused_bits("after writing 1 to the other bits", 1, 1, 1);
    env.reg_write(REG_INT_ENABLE, 0);
    expect_refused_bits("masked", 1, 1, 0);
    env.reg_write(REG_INT_ENABLE, IntRefused);
    expect_refused_bits("enabled again", 1, 1, 1);
    clear_int(IntRefused);
    expect_refused_bits("after writing 1 to bit 4", 0, 1, 0);
  endtask

  // A command to the active set point and a self-refresh entry leave
  // STATUS.SWITCH_REFUSED set.
  task status_kept(int sp);
    bit reached;
    int unsigned sre_before[NUM_CHANNELS];
    env.reg_write(REG_CMD, cmd_value(sp));
    #2us;
    expect_refused_bits("after a command to the active set point", 0, 1, 0);
    foreach (sre_before[ch]) sre_before[ch] = env.device[ch].n_sre;
    env.reg_write(REG_CMD, CMD_SR_ENTER);
    reached = 0;
    for (int k = 0; k < 2500 && !reached; k++) begin
      #20ns;
      reached = env.device[0].n_sre > sre_before[0] && env.device[1].n_sre > sre_before[1];
    end
    if (!reached) fy_tb_log::error("switch-refused", "no self-refresh 50 us after its command");
    wait_power_state(0, 0, 50us, reached);
    if (!reached) begin
      env.reg_write(REG_CMD, CMD_SR_EXIT);
      wait_power_state(0, 0, 50us, reached);
    end
    if (!reached) fy_tb_log::error("switch-refused", "still in self-refresh after 100 us");
    expect_refused_bits("after a self-refresh entry and exit", 0, 1, 0);
  endtask

  // A legal switch clears STATUS.SWITCH_REFUSED.
  task legal_switch(int sp);
    logic [31:0] int_status;
    clear_int(INT_SWITCH_DONE | IntRefused);
    switch_to(sp);
    expect_refused_bits($sformatf("after a legal switch to SP%0d", sp), 0, 0, 0);
    read_int(int_status);
    if ((int_status & INT_SWITCH_DONE) == 0) begin
      fy_tb_log::error("switch-refused", $sformatf(
                       "legal switch to SP%0d raised no SWITCH_DONE, INT_STATUS %08h", sp, int_status
                       ));
    end
  endtask

  // STEP-DOWN
  // Reads with one PHY error each on channel 0 until INT_STATUS.STEP_DOWN is
  // seen.
  task errors_until_step_down(output int unsigned injected, output bit seen);
    logic [31:0] value;
    injected = 0;
    value = 0;
    while ((value & INT_STEP_DOWN) == 0 && injected < 200) begin
      error_read(0, error_reads, error_blocks[error_reads%error_blocks.size()]);
      error_reads++;
      injected++;
      read_int(value);
    end
    seen = (value & INT_STEP_DOWN) != 0;
    if (!seen) fy_tb_log::error("switch-refused", $sformatf(
                                "no STEP_DOWN after %0d read errors", injected));
  endtask

  task step_down_refused();
    int unsigned injected;
    bit seen;
    bit clean;
    int unsigned rate_changes;
    logic [31:0] status;
    long_table(1, 137);
    expect_span(0, 1, fy_switch_bound::Supported + 1, fy_switch_bound::Supported + 1);
    env.reg_write(REG_ERR_WINDOW, 1024);
    env.reg_write(REG_ERR_THRESH, 3);
    env.set_ctrl(env.ctrl_value | CTRL_AUTO_STEP_DOWN);
    #(2.0 * 1024.0 * CclkPeriodNs[0] * 1ns);

    // Two windows over the threshold, each step-down refused
    for (int round = 0; round < 2; round++) begin
      clear_int(INT_STEP_DOWN);
      refusal.snapshot(0);
      errors_until_step_down(injected, seen);
      refusal.wait_outcome(20us);
      refusal.verify("switch-refused", 1, 1, 0, 0, clean);
      figure("switch-refused", $sformatf(
             "%s: step-down from SP0 to SP1 past the bound after %0d read errors (THRESH 3), %s",
             fy_switch_bound::pick(round == 0, "first window", "next window"), injected,
             fy_switch_bound::pick(clean, "refused with nothing issued", "not refused cleanly")));
      clear_int(IntRefused | INT_STEP_DOWN);
    end

    // Dropped: quiet windows bring no switch
    rate_changes = env.device[0].n_rate_changes;
    #(3.0 * 1024.0 * CclkPeriodNs[0] * 1ns);
    read_status(status);
    if (int'(status[1:0]) != 0 || env.device[0].n_rate_changes != rate_changes) begin
      fy_tb_log::error("switch-refused", $sformatf(
                       "refused step-down came back without errors: STATUS %08h, %0d rate changes",
                       status, env.device[0].n_rate_changes - rate_changes));
    end
    env.set_ctrl(env.ctrl_value & ~CTRL_AUTO_STEP_DOWN);
    short_table(1);
    expect_span(0, 1, 1, fy_switch_bound::Supported);
    legal_switch(1);
  endtask

  virtual task body();
    bit clean;
    int sp;
    for (int bank = 0; bank < 4; bank++) begin
      for (int column = 0; column < 2; column++) begin
        pages.push_back({16'd23, 2'(bank), 2'(column), 12'h000});
      end
    end
    env.bringup();
    start_monitor();
    refusal = new(env);
    refusal.start();
    for (int sp = 0; sp < NUM_SP; sp++) begin
      foreach (mrw_words[sp][k]) mrw_words[sp][k] = '0;
      mrw_words[sp][0] = fy_test_switch_refedge::mrw_entry(env.dev_cfg.fsp_mr_addr, sp, 4, 0);
    end
    current_sp(sp);
    if (sp != 0) fy_tb_log::error("switch-refused", $sformatf("booted at SP%0d, not SP0", sp));
    register_rule();
    foreach (pages[k]) env.fill(pages[k], 4096);
    for (int k = 0; k < 8; k++) error_blocks.push_back(block_addr(0, 5 * k, 26));
    foreach (error_blocks[k]) begin
      env.write_block(env.writer(k % env.num_ports), error_blocks[k], fy_random_data(), 6'(k));
    end

    // Software switch one cycle past the bound under traffic
    long_table(2, 59);
    expect_span(0, 2, fy_switch_bound::Supported + 1, fy_switch_bound::Supported + 1);
    background();
    #5us;
    env.reg_write(REG_INT_ENABLE, 0);
    refusal.request("switch-refused", 0, 2, 1, 1, 0, clean);
    figure("switch-refused", $sformatf(
           "software switch SP0 to SP2 one cycle past the bound under traffic: %s",
           fy_switch_bound::pick(clean, "refused with nothing issued", "not refused cleanly")));
    write_one_to_clear();

    // Refused again while the status bit is still set, with irq_o enabled
    refusal.request("switch-refused", 0, 2, 1, 1, 1, clean);
    clear_int(IntRefused);
    env.reg_write(REG_INT_ENABLE, 0);
    status_kept(0);

    short_table(2);
    expect_span(0, 2, 1, fy_switch_bound::Supported);
    legal_switch(2);
    expect_span(2, 0, 1, fy_switch_bound::Supported);
    switch_to(0);
    end_background();

    step_down_refused();
    figure("switch-refused", $sformatf(
           "%0d switches refused cleanly of 4, %0d read errors injected", refusal.n_refused,
           error_reads));
  endtask
endclass

// SWITCH BOUND TEST SELECTION
function automatic fy_test fy_make_switch_bound_test(string name, fy_tb_env env);
  fy_test_switch_refedge refedge;
  fy_test_switch_refused refused;
  case (name)
    "switch-refedge-hold": begin
      refedge = new(env, 0);
      return refedge;
    end
    "switch-refedge-drain": begin
      refedge = new(env, 1);
      return refedge;
    end
    "switch-refused": begin
      refused = new(env);
      return refused;
    end
    default: return null;
  endcase
endfunction
