// ADDRESSES TAKEN AS THE CONTROLLER RESET FALLS
// Each case offers one burst on an idle port so that its address handshake
// falls on the first or the second aclk edge after cresetn_i falls: an AR of
// four beats on every port and an AW of two beats on every general port,
// each at both edges, with a controller reset and a full initialization per
// case. The burst must end with SLVERR (every R beat, RLAST on the fourth,
// its own ID), and no column command may reach its blocks for the rest of
// the run. A case whose handshake lands on another edge is an error, since
// the rule would then go unchecked.
class fy_test_reset_ctrl_edge extends fy_test_reset;
  localparam int ReadBeats = 4;
  localparam int WriteBeats = 2;
  localparam time AnswerLimit = 20us;
  localparam time InitLimit = 200us;

  fy_rt_watch watch;
  logic [AXI_ADDR_W-1:0] watched[$];
  int unsigned cases_run;
  int unsigned cases_reached;

  function new(fy_tb_env env);
    super.new(env);
  endfunction

  task aclk_period(int port, output time period);
    time first;
    @(posedge env.axi_vif[port].aclk);
    first = $time;
    @(posedge env.axi_vif[port].aclk);
    period = $time - first;
  endtask

  function fy_axi_txn edge_burst(int case_index, int port, bit write);
    fy_axi_txn txn;
    txn = new();
    txn.write = write;
    txn.id = AXI_ID_W'(6'h10 + case_index);
    txn.addr = block_addr(case_index % 2, 4 * port, 32'h0060 + case_index);
    txn.len = AXI_LEN_W'((write ? WriteBeats : ReadBeats) - 1);
    if (write) txn.fill_payload(0);
    for (int beat = 0; beat < txn.beats(); beat++) begin
      watch.watch(txn.beat_addr(beat));
      watched.push_back(txn.beat_addr(beat));
    end
    return txn;
  endfunction

  // Edge count of the handshake after the fall, zero if none by the second.
  function int edge_of(fy_axi_txn txn, time edges[2]);
    if (!txn.addr_done) return 0;
    if (txn.t_addr == edges[0]) return 1;
    if (txn.t_addr == edges[1]) return 2;
    return 0;
  endfunction

  task one_case(int case_index, int port, bit write, int edge_index);
    fy_axi_master master;
    virtual fy_axi_if vif;
    fy_axi_txn txn;
    fy_axi_txn check_txn;
    time period;
    time edges[2];
    time waited;
    int taken_at;
    string name;
    master = env.master[port];
    vif = env.axi_vif[port];
    name = $sformatf("case %0d port %0d %s at edge %0d", case_index, port, write ? "AW" : "AR",
                     edge_index);
    cases_run++;
    master.wait_idle();
    aclk_period(port, period);
    master.ar_gap_pct = 0;
    master.aw_gap_pct = 0;
    master.w_gap_pct = 0;
    txn = edge_burst(case_index, port, write);

    // Offer and reset
    // VALID rises at a falling edge. For edge 1 the reset falls a quarter
    // period after the VALID, for edge 2 the burst is offered after edge 1.
    @(posedge vif.aclk);
    #1ps;
    if (edge_index == 1) master.submit(txn);
    @(negedge vif.aclk);
    #(period / 4);
    if (edge_index == 1 && (write ? vif.awvalid : vif.arvalid) !== 1'b1) begin
      fy_tb_log::error("reset-ctrl-edge", {name, ": VALID not driven before the reset"});
    end
    env.ctrl_reset_assert();
    @(posedge vif.aclk);
    edges[0] = $time;
    #1ps;
    if (edge_index == 2) master.submit(txn);
    @(posedge vif.aclk);
    edges[1] = $time;
    @(negedge vif.aclk);
    #1ps;
    taken_at = edge_of(txn, edges);
    if (taken_at == edge_index) cases_reached++;
    else begin
      fy_tb_log::error("reset-ctrl-edge", $sformatf(
                       "%s: handshake not at that edge (%s), so the case was not exercised", name,
                       taken_at == 0 ? "none in the first two edges" : $sformatf(
                       "at edge %0d", taken_at)));
    end

    // Release and initialization
    random_delay(100, 800);
    env.rst_vif.cresetn = 1'b1;
    waited = 0;
    while (env.ctrl_in_init && waited < InitLimit) begin
      #100ns;
      waited += 100ns;
    end
    if (env.ctrl_in_init) fy_tb_log::error("reset-ctrl-edge", {name, ": initialization did not end"});

    // Answer of the burst
    waited = 0;
    while (!txn.done && waited < AnswerLimit) begin
      #10ns;
      waited += 10ns;
    end
    if (!txn.done) begin
      fy_tb_log::error("reset-ctrl-edge", $sformatf(
                       "%s: no answer within %0t of the release: %s", name, AnswerLimit,
                       txn.describe()));
    end else if (taken_at != 0) begin
      if (write) begin
        if (txn.bresp != RESP_SLVERR || txn.w_sent != WriteBeats) begin
          fy_tb_log::error("reset-ctrl-edge", $sformatf(
                           "%s: BRESP %0d after %0d W beats, expected SLVERR after %0d: %s", name,
                           txn.bresp, txn.w_sent, WriteBeats, txn.describe()));
        end
      end else begin
        if (txn.r_seen != ReadBeats || txn.rresp.size() != ReadBeats) begin
          fy_tb_log::error("reset-ctrl-edge", $sformatf(
                           "%s: %0d R beats, expected %0d: %s", name, txn.r_seen, ReadBeats,
                           txn.describe()));
        end
        foreach (txn.rresp[beat]) begin
          if (txn.rresp[beat] != RESP_SLVERR || txn.rdata[beat] !== '0) begin
            fy_tb_log::error("reset-ctrl-edge", $sformatf(
                             "%s: R beat %0d RRESP %0d, expected SLVERR with zero data: %s", name,
                             beat, txn.rresp[beat], txn.describe()));
          end
        end
      end
    end

    // The port serves normal traffic again
    master.ar_gap_pct = 30;
    master.aw_gap_pct = 30;
    master.w_gap_pct = 30;
    if (!env.read_only[port]) begin
      env.write_block(port, block_addr(case_index % 2, 4 * port + 2, 32'h0060 + case_index),
                      fy_random_data(), 6'h21);
      if (env.last_txn.bresp != RESP_OKAY) begin
        fy_tb_log::error("reset-ctrl-edge", $sformatf(
                         "%s: write after initialization BRESP %0d", name, env.last_txn.bresp));
      end
    end
    env.read_block(port, block_addr(case_index % 2, 4 * port + 2, 32'h0060 + case_index),
                   check_txn, 6'h22);
    if (check_txn.rresp[0] != RESP_OKAY) begin
      fy_tb_log::error("reset-ctrl-edge", $sformatf(
                       "%s: read after initialization RRESP %0d", name, check_txn.rresp[0]));
    end
    fy_tb_log::info("reset-ctrl-edge", $sformatf(
                    "%s: handshake at edge %0d, answered %s", name, taken_at,
                    !txn.done ? "never" : write ? $sformatf(
                    "BRESP %0d", txn.bresp) : $sformatf(
                    "%0d beats", txn.r_seen)));
  endtask

  // Column commands to any watched block, over the whole run
  function void check_untouched();
    int unsigned touched;
    touched = 0;
    foreach (watched[k]) begin
      logic [BURST_ADDR_W-1:0] block;
      block = watched[k][AXI_ADDR_W-1:BURST_OFFSET_W];
      if ((watch.rd_times.exists(block) && watch.rd_times[block].size() > 0) ||
          (watch.wr_times.exists(block) && watch.wr_times[block].size() > 0)) begin
        touched++;
        fy_tb_log::error("reset-ctrl-edge", $sformatf(
                         "block %08h of a burst taken at the reset reached DRAM (%0d RD, %0d WR)",
                         watched[k], watch.rd_times.exists(block) ? watch.rd_times[block].size() : 0,
                         watch.wr_times.exists(block) ? watch.wr_times[block].size() : 0));
      end
    end
  endfunction

  // A write and a read of a watched block outside the cases must both be
  // seen, or the check above could not have failed.
  task control_access();
    logic [AXI_ADDR_W-1:0] control;
    logic [BURST_ADDR_W-1:0] block;
    fy_axi_txn txn;
    control = block_addr(1, 3, 32'h007F);
    block = control[AXI_ADDR_W-1:BURST_OFFSET_W];
    watch.watch(control);
    env.write_block(env.writer(0), control, fy_random_data(), 6'h26);
    env.read_block(0, control, txn, 6'h27);
    #1us;
    if (!watch.wr_times.exists(block) || !watch.rd_times.exists(block) ||
        watch.wr_times[block].size() == 0 || watch.rd_times[block].size() == 0) begin
      fy_tb_log::error("reset-ctrl-edge", $sformatf(
                       "control block %08h: WR or RD not seen by the device watch", control));
    end
  endtask

  virtual task body();
    int case_index;
    setup();
    watch = new(env);
    watch.run();
    cases_run = 0;
    cases_reached = 0;
    case_index = 0;
    for (int port = 0; port < env.num_ports; port++) begin
      for (int kind = 0; kind < 2; kind++) begin
        if (kind == 1 && env.read_only[port]) continue;
        for (int edge_index = 1; edge_index <= 2; edge_index++) begin
          one_case(case_index, port, kind == 1, edge_index);
          case_index++;
        end
      end
    end

    // Traffic after the cases, then the check that no burst reached DRAM
    foreach (pages[k]) env.fill(pages[k], 4096);
    random_traffic(pages, 100, 70, 8);
    env.wait_all_idle();
    check_untouched();
    control_access();
    $display(
        "FIGURE reset-ctrl-edge: %0d cases, %0d with the handshake at the intended edge, %0d addresses taken after cresetn_i fell, %0d SLVERR answers of reset transactions, %0d blocks watched for column commands",
        cases_run, cases_reached, env.sb.n_late_accepts, env.sb.n_reset_slverr, watched.size());
  endtask
endclass

// RESET EDGE TEST SELECTION
function automatic fy_test fy_make_reset_edge_test(string name, fy_tb_env env);
  fy_test_reset_ctrl_edge ctrl_edge;
  case (name)
    "reset-ctrl-edge": begin
      ctrl_edge = new(env);
      return ctrl_edge;
    end
    default: return fy_make_regs_test(name, env);
  endcase
endfunction
