// Checks every B and R of every port against the reference model.
class fy_scoreboard;
  fy_ref_model model;

  // OUTSTANDING PER PORT
  fy_axi_txn writes[MAX_PORTS][$];  // AW order, B pending
  fy_axi_txn reads[MAX_PORTS][int][$];  // per ID, AR order
  int reads_out[MAX_PORTS];
  int writes_out[MAX_PORTS];
  longint unsigned next_seq[MAX_PORTS];
  int unsigned max_reads;  // reads a port may hold, MAX_READS of the DUT
  fy_wr_rec records[longint unsigned][$];  // by transaction serial
  logic [BURST_ADDR_W-1:0] record_blocks[longint unsigned][$];

  // READ ERRORS FROM THE PHY
  // Tests that inject a double read failure allow that many SLVERR beats
  // outside every region fault.
  int unsigned phy_slverr_allowed;
  int unsigned phy_slverr_seen;

  // CONTROLLER RESET WINDOW
  // An address accepted after cresetn_i fell, and every response first shown
  // after the second aclk edge of its port from the fall, must be SLVERR.
  time ctrl_fall;
  bit ctrl_in_init;
  int unsigned fall_index;
  int unsigned edges_after_fall[MAX_PORTS];
  time okay_limit[MAX_PORTS][int unsigned];  // second aclk edge after each fall
  int unsigned hit_fall[longint unsigned];  // by serial, the first fall that hit it
  bit late_accept[longint unsigned];  // by serial, address taken after the fall

  // First edge at which the B (0) or R (1) shown at the last two edges was
  // valid, written by the env at every falling aclk edge.
  time shown_at[MAX_PORTS][2][2];
  time shown_first[MAX_PORTS][2][2];
  bit shown_valid[MAX_PORTS][2][2];

  // COUNTS
  longint unsigned n_r_beats;
  longint unsigned n_b;
  longint unsigned n_r_slverr;
  longint unsigned n_b_slverr;
  longint unsigned n_data_checked;
  longint unsigned n_reset_okay;  // OKAY answers to transactions hit by a controller reset
  longint unsigned n_reset_slverr;
  longint unsigned n_reset_data_checked;
  longint unsigned n_late_accepts;
  time last_progress;

  // READ LIMIT AND READ BEATS PER CHANNEL
  int unsigned peak_reads[MAX_PORTS];
  longint unsigned n_at_read_limit[MAX_PORTS];  // ARs that brought the port to max_reads
  longint unsigned read_beats[NUM_CHANNELS];  // beats of accepted reads, by channel of the block

  function new(fy_ref_model model);
    this.model = model;
    max_reads = MAX_READS;
    foreach (reads_out[p]) begin
      reads_out[p]  = 0;
      writes_out[p] = 0;
      next_seq[p]   = 0;
      peak_reads[p] = 0;
      n_at_read_limit[p] = 0;
    end
    foreach (read_beats[ch]) read_beats[ch] = 0;
    phy_slverr_allowed = 0;
    phy_slverr_seen = 0;
    n_r_beats = 0;
    n_b = 0;
    n_r_slverr = 0;
    n_b_slverr = 0;
    n_data_checked = 0;
    n_reset_okay = 0;
    n_reset_slverr = 0;
    n_reset_data_checked = 0;
    n_late_accepts = 0;
    last_progress = 0;
    ctrl_fall = 0;
    ctrl_in_init = 0;
    fall_index = 0;
    foreach (shown_valid[p, k, slot]) begin
      shown_at[p][k][slot] = 0;
      shown_first[p][k][slot] = 0;
      shown_valid[p][k][slot] = 0;
    end
  endfunction

  function void error(int port, string message);
    fy_tb_log::error($sformatf("sb p%0d", port), message);
  endfunction

  function time oldest_read();
    time oldest;
    oldest = $time;
    for (int port = 0; port < MAX_PORTS; port++) begin
      foreach (reads[port][id]) begin
        if (reads[port][id].size() > 0 && reads[port][id][0].t_addr < oldest) begin
          oldest = reads[port][id][0].t_addr;
        end
      end
    end
    return oldest;
  endfunction

  function int outstanding();
    int total;
    total = 0;
    for (int port = 0; port < MAX_PORTS; port++) total += reads_out[port] + writes_out[port];
    return total;
  endfunction

  // WRITE PATH
  function void add_beat_record(fy_axi_txn txn, int beat, bit optional);
    fy_wr_rec rec;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_STRB_W-1:0] strb;
    if (txn.ctrl_reset_hit) return;
    addr = txn.beat_addr(beat);
    strb = txn.wstrb[beat] & fy_beat_lanes(addr, txn.size);
    if (strb == '0) return;
    rec = new();
    rec.port = txn.port;
    rec.seq = (txn.seq << 8) | longint'(beat);
    rec.t_aw = txn.t_addr;
    rec.b_done = 0;
    rec.optional = optional;
    rec.strb = strb;
    rec.data = txn.wdata[beat];
    records[txn.serial].push_back(rec);
    record_blocks[txn.serial].push_back(addr[AXI_ADDR_W-1:BURST_OFFSET_W]);
    model.add_write(rec, addr[AXI_ADDR_W-1:BURST_OFFSET_W], oldest_read());
  endfunction

  function void aw(int port, fy_axi_txn txn, time now);
    txn.t_addr = now;
    txn.addr_done = 1;
    txn.seq = next_seq[port]++;
    if (writes_out[port] >= int'(MAX_WRITES)) begin
      error(port, $sformatf(
            "AW accepted with %0d writes outstanding: %s", writes_out[port], txn.describe()));
    end
    writes_out[port]++;
    writes[port].push_back(txn);
    note_late_accept(txn, now);
    for (int beat = 0; beat < txn.w_sent; beat++) add_beat_record(txn, beat, 0);
    last_progress = now;
  endfunction

  function void w(int port, fy_axi_txn txn, int beat, time now);
    txn.t_beat.push_back(now);
    txn.w_sent = beat + 1;
    model.count_bytes(port, BURST_BYTES, now);
    if (txn.addr_done) add_beat_record(txn, beat, 0);
  endfunction

  function void b(int port, logic [AXI_ID_W-1:0] id, logic [1:0] resp, time now);
    fy_axi_txn txn;
    fy_region_result_e result;
    bit any_fail;
    bit any_either;
    n_b++;
    last_progress = now;
    if (writes[port].size() == 0) begin
      error(port, $sformatf("B id=%0h without an outstanding write", id));
      return;
    end
    txn = writes[port].pop_front();
    writes_out[port]--;
    txn.bresp  = resp;
    txn.t_done = now;
    txn.done   = 1;
    if (id !== txn.id)
      error(port, $sformatf("B id=%0h, expected %s (AW order)", id, txn.describe()));
    if (txn.w_sent != txn.beats()) begin
      error(port, $sformatf(
            "B before the last W beat (%0d of %0d): %s", txn.w_sent, txn.beats(), txn.describe()));
    end
    if (resp == RESP_SLVERR) n_b_slverr++;
    if (txn.ctrl_reset_hit) check_reset_answer(port, txn, 0, resp, now);

    // Region outcome of every beat
    any_fail   = 0;
    any_either = 0;
    for (int beat = 0; beat < txn.beats(); beat++) begin
      result = model.region_check(port, txn.beat_addr(beat), 1, txn.t_addr, now);
      if (result == REGION_FAIL) any_fail = 1;
      if (result == REGION_EITHER) any_either = 1;
    end
    if (resp != RESP_OKAY && resp != RESP_SLVERR) begin
      error(port, $sformatf("BRESP %0d: %s", resp, txn.describe()));
    end else if (!txn.ctrl_reset_hit) begin
      if (resp == RESP_OKAY && any_fail) begin
        error(port, $sformatf("B OKAY but a beat fails its region: %s", txn.describe()));
      end
      if (resp == RESP_SLVERR && !any_fail && !any_either) begin
        error(port, $sformatf("B SLVERR but every beat passes its region: %s", txn.describe()));
      end
    end

    // Settle the memory records
    if (records.exists(txn.serial)) begin
      foreach (records[txn.serial][k]) begin
        fy_wr_rec rec;
        logic [BURST_ADDR_W-1:0] block;
        rec = records[txn.serial][k];
        block = record_blocks[txn.serial][k];
        rec.t_b = now;
        rec.b_done = 1;
        if (txn.ctrl_reset_hit) begin
          model.remove_write(rec, block);
          continue;
        end
        result = model.region_check(port, {block, 5'd0}, 1, txn.t_addr, now);
        if (resp == RESP_SLVERR && result == REGION_FAIL) model.remove_write(rec, block);
        else if (resp == RESP_SLVERR && result == REGION_EITHER) rec.optional = 1;
      end
      records.delete(txn.serial);
      record_blocks.delete(txn.serial);
    end
    forget_reset(txn);
  endfunction

  // READ PATH
  function void ar(int port, fy_axi_txn txn, time now);
    logic [AXI_ADDR_W-1:0] beat_addr;
    txn.t_addr = now;
    txn.addr_done = 1;
    txn.seq = next_seq[port]++;
    if (reads_out[port] >= int'(max_reads)) begin
      error(port, $sformatf(
            "AR accepted with %0d reads outstanding, limit %0d: %s",
            reads_out[port], max_reads, txn.describe()));
    end
    reads_out[port]++;
    if (reads_out[port] > int'(peak_reads[port])) peak_reads[port] = reads_out[port];
    if (reads_out[port] == int'(max_reads)) n_at_read_limit[port]++;
    for (int beat = 0; beat < txn.beats(); beat++) begin
      beat_addr = txn.beat_addr(beat);
      read_beats[int'(beat_addr[8])]++;
    end
    reads[port][int'(txn.id)].push_back(txn);
    note_late_accept(txn, now);
    last_progress = now;
  endfunction

  // Returns 1 when the beat completes its transaction.
  function bit r(int port, logic [AXI_ID_W-1:0] id, logic [AXI_DATA_W-1:0] data, logic [1:0] resp,
                 logic last, time now);
    fy_axi_txn txn;
    fy_region_result_e result;
    logic [AXI_ADDR_W-1:0] addr;
    int beat;
    string mismatch;
    n_r_beats++;
    last_progress = now;
    if (!reads[port].exists(int'(id)) || reads[port][int'(id)].size() == 0) begin
      error(port, $sformatf("R id=%0h without an outstanding read", id));
      return 0;
    end
    txn  = reads[port][int'(id)][0];
    beat = txn.r_seen++;
    txn.rdata.push_back(data);
    txn.rresp.push_back(resp);
    txn.t_beat.push_back(now);
    addr = txn.beat_addr(beat);
    model.count_bytes(port, BURST_BYTES, now);

    if (last !== (beat == txn.beats() - 1)) begin
      error(port, $sformatf(
            "RLAST=%0b on beat %0d of %0d: %s", last, beat, txn.beats(), txn.describe()));
    end
    result = model.region_check(port, addr, 0, txn.t_addr, now);
    if (txn.ctrl_reset_hit) check_reset_answer(port, txn, 1, resp, now);
    if (resp == RESP_SLVERR) begin
      n_r_slverr++;
      if (data !== '0)
        error(port, $sformatf("SLVERR beat %0d with data: %s", beat, txn.describe()));
      if (result == REGION_PASS && !txn.ctrl_reset_hit) begin
        if (phy_slverr_seen < phy_slverr_allowed) phy_slverr_seen++;
        else error(port, $sformatf("SLVERR on beat %0d inside a region: %s", beat, txn.describe()));
      end
    end else if (resp == RESP_OKAY) begin
      if (result == REGION_FAIL) begin
        error(port, $sformatf("OKAY on beat %0d that fails its region: %s", beat, txn.describe()));
      end else begin
        if (!txn.ctrl_reset_hit) begin
          mismatch = model.check_read(addr[AXI_ADDR_W-1:BURST_OFFSET_W], txn.t_addr, now, data);
        end else if (hit_fall.exists(txn.serial) && hit_fall[txn.serial] == fall_index &&
                     !late_accept.exists(txn.serial)) begin
          mismatch = model.check_read_before_reset(addr[AXI_ADDR_W-1:BURST_OFFSET_W], txn.t_addr,
                                                   now, data);
          n_reset_data_checked++;
        end else begin
          mismatch = "";
          if (!late_accept.exists(txn.serial)) error(port, $sformatf(
                "R beat %0d OKAY not compared, read older than the last controller reset: %s",
                beat, txn.describe()));
        end
        n_data_checked++;
        if (mismatch != "") begin
          error(port, $sformatf(
                "data on beat %0d (block %08h): %s: %s",
                beat,
                {
                  addr[AXI_ADDR_W-1:BURST_OFFSET_W], 5'd0
                },
                mismatch,
                txn.describe()
                ));
        end
      end
    end else begin
      error(port, $sformatf("RRESP %0d on beat %0d: %s", resp, beat, txn.describe()));
    end

    if (beat == txn.beats() - 1) begin
      void'(reads[port][int'(id)].pop_front());
      reads_out[port]--;
      txn.t_done = now;
      txn.done   = 1;
      forget_reset(txn);
      return 1;
    end
    return 0;
  endfunction

  // RESETS
  // Port reset: writes without B may have reached DRAM in part. A handshake
  // in the edge just before the reset may not have been seen by the agent,
  // so one more W beat than seen is allowed as well.
  function void port_reset(int port, fy_axi_txn unfinished[$], time now);
    int recorded;
    int limit;
    foreach (unfinished[k]) begin
      fy_axi_txn txn;
      txn = unfinished[k];
      txn.aborted = 1;
      txn.done = 1;
      if (!txn.write) continue;
      recorded = 0;
      if (!txn.addr_done) begin
        txn.t_addr = now - time'(4ns);
        txn.seq = next_seq[port]++;
        txn.addr_done = 1;
      end else begin
        recorded = txn.w_sent;
      end
      limit = (txn.w_sent + 1 < txn.beats()) ? txn.w_sent + 1 : txn.beats();
      for (int beat = recorded; beat < limit; beat++) add_beat_record(txn, beat, 1);
      if (records.exists(txn.serial)) begin
        foreach (records[txn.serial][j]) begin
          records[txn.serial][j].optional = 1;
          records[txn.serial][j].b_done = 1;
          records[txn.serial][j].t_b = now;
        end
        records.delete(txn.serial);
        record_blocks.delete(txn.serial);
      end
    end
    writes[port].delete();
    reads[port].delete();
    reads_out[port]  = 0;
    writes_out[port] = 0;
  endfunction

  // Controller reset: outstanding work may end in SLVERR and DRAM is lost.
  function void ctrl_reset(time now);
    fall_index++;
    ctrl_fall = now;
    ctrl_in_init = 1;
    foreach (edges_after_fall[port]) edges_after_fall[port] = 0;
    for (int port = 0; port < MAX_PORTS; port++) begin
      foreach (writes[port][k]) mark_reset_hit(writes[port][k]);
      foreach (reads[port][id]) foreach (reads[port][id][k]) mark_reset_hit(reads[port][id][k]);
    end
    model.clear_memory();
  endfunction

  function void mark_reset_hit(fy_axi_txn txn);
    if (!txn.ctrl_reset_hit) hit_fall[txn.serial] = fall_index;
    txn.ctrl_reset_hit = 1;
  endfunction

  function void forget_reset(fy_axi_txn txn);
    hit_fall.delete(txn.serial);
    late_accept.delete(txn.serial);
  endfunction

  // Must run before the beats of txn are recorded, because a write whose
  // address was taken after the fall is never performed. A handshake at the
  // last edge before the fall reaches the scoreboard only at the falling edge
  // after it, so it is marked here as outstanding at the reset.
  function void note_late_accept(fy_axi_txn txn, time now);
    if (!ctrl_in_init) return;
    mark_reset_hit(txn);
    if (now <= ctrl_fall) return;
    late_accept[txn.serial] = 1;
    n_late_accepts++;
  endfunction

  // One aclk edge of port after the fall of cresetn_i, at edge_time.
  function void count_edge(int port, time edge_time);
    if (!ctrl_in_init || edge_time <= ctrl_fall || edges_after_fall[port] >= 2) return;
    edges_after_fall[port]++;
    if (edges_after_fall[port] == 2) okay_limit[port][fall_index] = edge_time;
  endfunction

  // The env calls this at every falling aclk edge with the B (kind 0) or R
  // (kind 1) VALID of the cycle that began at edge_time.
  function void note_shown(int port, int kind, time edge_time, bit valid, bit fired);
    shown_at[port][kind][1] = shown_at[port][kind][0];
    shown_first[port][kind][1] = shown_first[port][kind][0];
    shown_valid[port][kind][1] = shown_valid[port][kind][0];
    shown_at[port][kind][0] = edge_time;
    if (valid && (!shown_valid[port][kind][1] || fired)) shown_first[port][kind][0] = edge_time;
    shown_valid[port][kind][0] = valid;
  endfunction

  // The agent and the env both run at the falling edge, so the entry for the
  // cycle before the handshake at now is either the newest or the one before.
  function bit first_shown(int port, int kind, time now, output time first);
    int slot;
    slot  = (shown_at[port][kind][0] == now) ? 1 : 0;
    first = shown_first[port][kind][slot];
    return shown_valid[port][kind][slot] && shown_at[port][kind][slot] < now;
  endfunction

  // A transaction hit by the controller reset may be answered OKAY only if
  // the answer was first shown at or before the second aclk edge after the
  // fall, and never if its address was taken after the fall.
  function void check_reset_answer(int port, fy_axi_txn txn, int kind, logic [1:0] resp,
                                   time now);
    time first;
    time limit;
    int unsigned fall;
    string name;
    name = (kind == 0) ? "B" : $sformatf("R beat %0d", txn.r_seen - 1);
    if (resp == RESP_SLVERR) begin
      n_reset_slverr++;
      return;
    end
    if (resp != RESP_OKAY) return;
    if (late_accept.exists(txn.serial)) begin
      error(port, $sformatf(
            "%s OKAY for an address taken after cresetn_i fell: %s", name, txn.describe()));
      return;
    end
    if (!first_shown(port, kind, now, first)) begin
      error(port, $sformatf(
            "%s handshake at %0t without a VALID seen in the cycle before: %s",
            name, now, txn.describe()));
      return;
    end
    fall  = hit_fall.exists(txn.serial) ? hit_fall[txn.serial] : fall_index;
    limit = okay_limit[port].exists(fall) ? okay_limit[port][fall] : now;
    if (first > limit) begin
      error(port, $sformatf(
            "%s OKAY first shown at %0t, after the second aclk edge (%0t) from cresetn_i falling: %s",
            name, first, limit, txn.describe()));
      return;
    end
    n_reset_okay++;
  endfunction

  // END OF TEST
  function int unsigned check_empty();
    int unsigned lost;
    lost = 0;
    for (int port = 0; port < MAX_PORTS; port++) begin
      foreach (writes[port][k]) begin
        error(port, $sformatf("no B for %s", writes[port][k].describe()));
        lost++;
      end
      foreach (reads[port][id]) begin
        foreach (reads[port][id][k]) begin
          error(port, $sformatf(
                "read incomplete (%0d beats): %s",
                reads[port][id][k].r_seen,
                reads[port][id][k].describe()
                ));
          lost++;
        end
      end
    end
    return lost;
  endfunction
endclass
