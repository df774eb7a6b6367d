// AXI4 master on one port: random valid gaps and READY backpressure.
class fy_axi_master;
  int port;
  virtual fy_axi_if vif;
  fy_scoreboard sb;

  // KNOBS
  int unsigned aw_gap_pct = 30;  // chance of a cycle without a new AW
  int unsigned w_gap_pct = 30;
  int unsigned ar_gap_pct = 30;
  int unsigned b_ready_pct = 70;
  int unsigned r_ready_pct = 70;
  int unsigned max_reads = MAX_READS;
  int unsigned max_writes = MAX_WRITES;
  bit enabled = 1;
  bit verbose = 0;  // print every handshake
  bit read_only = 0;

  // QUEUES
  fy_axi_txn aw_queue[$];  // waiting for AW
  fy_axi_txn w_queue[$];  // W beats left, in AW order
  fy_axi_txn ar_queue[$];
  fy_axi_txn in_flight[$];  // address sent, response pending
  fy_axi_txn aw_current;
  fy_axi_txn ar_current;
  int w_beat;
  int reads_out;
  int writes_out;
  bit in_reset;
  longint unsigned n_submitted;
  longint unsigned n_completed;

  function new(int port, virtual fy_axi_if vif, fy_scoreboard sb);
    this.port = port;
    this.vif = vif;
    this.sb = sb;
    aw_current = null;
    ar_current = null;
    w_beat = 0;
    reads_out = 0;
    writes_out = 0;
    in_reset = 1;
    n_submitted = 0;
    n_completed = 0;
  endfunction

  // With first set, the burst goes ahead of everything still queued.
  function void submit(fy_axi_txn txn, bit first = 0);
    txn.port = port;
    n_submitted++;
    if (txn.write && read_only) begin
      fy_tb_log::error($sformatf("p%0d", port), {
                       "write offered to a read-only port: ", txn.describe()});
      return;
    end
    if (txn.write && first) aw_queue.push_front(txn);
    else if (txn.write) aw_queue.push_back(txn);
    else if (first) ar_queue.push_front(txn);
    else ar_queue.push_back(txn);
  endfunction

  function bit idle();
    return aw_queue.size() == 0 && ar_queue.size() == 0 && w_queue.size() == 0 &&
        in_flight.size() == 0 && aw_current == null && ar_current == null;
  endfunction

  function int pending();
    return aw_queue.size() + ar_queue.size() + in_flight.size() + w_queue.size();
  endfunction

  // DRIVE
  function void drive_idle();
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.arvalid = 1'b0;
    vif.bready  = 1'b0;
    vif.rready  = 1'b0;
  endfunction

  function void drive_aw(fy_axi_txn txn);
    vif.awvalid = 1'b1;
    vif.awid = txn.id;
    vif.awaddr = txn.addr;
    vif.awlen = txn.len;
    vif.awsize = txn.size;
    vif.awburst = txn.burst;
  endfunction

  function void drive_ar(fy_axi_txn txn);
    vif.arvalid = 1'b1;
    vif.arid = txn.id;
    vif.araddr = txn.addr;
    vif.arlen = txn.len;
    vif.arsize = txn.size;
    vif.arburst = txn.burst;
    vif.aruser = txn.user;
  endfunction

  function void remove_in_flight(fy_axi_txn txn);
    foreach (in_flight[k]) begin
      if (in_flight[k] == txn) begin
        in_flight.delete(k);
        return;
      end
    end
  endfunction

  // Everything of this port not yet answered is dropped at a port reset.
  function void abort_all();
    fy_axi_txn unfinished[$];
    unfinished = in_flight;
    if (aw_current != null) unfinished.push_back(aw_current);
    if (ar_current != null) unfinished.push_back(ar_current);
    foreach (w_queue[k]) begin
      if (w_queue[k] != aw_current && !w_queue[k].addr_done) unfinished.push_back(w_queue[k]);
    end
    foreach (aw_queue[k]) unfinished.push_back(aw_queue[k]);
    foreach (ar_queue[k]) unfinished.push_back(ar_queue[k]);
    sb.port_reset(port, unfinished, $time);
    n_completed += longint'(unfinished.size());
    aw_queue.delete();
    ar_queue.delete();
    w_queue.delete();
    in_flight.delete();
    aw_current = null;
    ar_current = null;
    w_beat = 0;
    reads_out = 0;
    writes_out = 0;
  endfunction

  // One falling edge: take the handshakes of the last rising edge, then
  // drive the next cycle.
  function void step();
    fy_axi_txn txn;
    time edge_time;

    // VALID may rise only after an edge that saw the reset high.
    if (vif.aresetn !== 1'b1 || vif.aresetn_q !== 1'b1) begin
      if (!in_reset) abort_all();
      in_reset = 1;
      drive_idle();
      return;
    end
    in_reset  = 0;
    edge_time = vif.edge_time_q;

    // Handshakes, completions first so a slot freed in an edge counts as
    // free for an address taken in the same edge
    if (verbose) trace();
    if (vif.b_fire) begin
      txn = (sb.writes[port].size() > 0) ? sb.writes[port][0] : null;
      sb.b(port, vif.b_id_q, vif.b_resp_q, edge_time);
      if (txn != null) begin
        remove_in_flight(txn);
        writes_out--;
        n_completed++;
      end
    end
    if (vif.r_fire) begin
      txn = null;
      if (sb.reads[port].exists(int'(vif.r_id_q)) && sb.reads[port][int'(vif.r_id_q)].size() > 0)
        txn = sb.reads[port][int'(vif.r_id_q)][0];
      if (sb.r(
              port, vif.r_id_q, vif.r_data_q, vif.r_resp_q, vif.r_last_q, edge_time
          ) && txn != null) begin
        remove_in_flight(txn);
        reads_out--;
        n_completed++;
      end
    end

    if (vif.aw_fire && aw_current != null) begin
      sb.aw(port, aw_current, edge_time);
      in_flight.push_back(aw_current);
      writes_out++;
      aw_current  = null;
      vif.awvalid = 1'b0;
    end
    if (vif.w_fire && w_queue.size() > 0) begin
      txn = w_queue[0];
      sb.w(port, txn, w_beat, edge_time);
      w_beat++;
      vif.wvalid = 1'b0;
      if (w_beat == txn.beats()) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end
    end
    if (vif.ar_fire && ar_current != null) begin
      sb.ar(port, ar_current, edge_time);
      in_flight.push_back(ar_current);
      reads_out++;
      ar_current  = null;
      vif.arvalid = 1'b0;
    end
    if (!enabled) begin
      if (aw_current == null) vif.awvalid = 1'b0;
      if (ar_current == null) vif.arvalid = 1'b0;
    end

    // Write address
    if (enabled && aw_current == null && aw_queue.size() > 0 &&
        writes_out < int'(max_writes) && $urandom % 100 >= aw_gap_pct) begin
      aw_current = aw_queue.pop_front();
      w_queue.push_back(aw_current);
      drive_aw(aw_current);
    end

    // Write data, may run ahead of its AW
    if (!vif.wvalid && w_queue.size() > 0 && $urandom % 100 >= w_gap_pct) begin
      txn = w_queue[0];
      vif.wvalid = 1'b1;
      vif.wdata = txn.wdata[w_beat];
      vif.wstrb = txn.wstrb[w_beat];
      vif.wlast = (w_beat == txn.beats() - 1);
    end

    // Read address
    if (enabled && ar_current == null && ar_queue.size() > 0 && reads_out < int'(max_reads) &&
        $urandom % 100 >= ar_gap_pct) begin
      ar_current = ar_queue.pop_front();
      drive_ar(ar_current);
    end

    // Response backpressure
    vif.bready = ($urandom % 100 < b_ready_pct);
    vif.rready = ($urandom % 100 < r_ready_pct);
  endfunction

  function void trace();
    string text;
    text = "";
    if (vif.aw_fire) text = {text, " AW"};
    if (vif.w_fire) text = {text, " W"};
    if (vif.b_fire) text = {text, $sformatf(" B(id=%0h resp=%0d)", vif.b_id_q, vif.b_resp_q)};
    if (vif.ar_fire) text = {text, " AR"};
    if (vif.r_fire) begin
      text = {
        text, $sformatf(" R(id=%0h resp=%0d last=%0b)", vif.r_id_q, vif.r_resp_q, vif.r_last_q)
      };
    end
    if (text != "") fy_tb_log::info($sformatf("p%0d", port), {"handshake", text});
  endfunction

  task run();
    drive_idle();
    fork
      forever begin
        @(negedge vif.aclk);
        step();
      end
      // AXI requires VALID low while the port is in reset.
      forever begin
        @(negedge vif.aresetn);
        drive_idle();
      end
    join_none
  endtask

  task wait_done(fy_axi_txn txn);
    while (!txn.done) @(negedge vif.aclk);
  endtask

  task wait_idle();
    while (!idle()) @(negedge vif.aclk);
  endtask
endclass
