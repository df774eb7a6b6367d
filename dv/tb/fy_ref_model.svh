// One 32-byte write request as seen by the memory image.
class fy_wr_rec;
  int port;
  longint unsigned seq;  // order within the port, AW order then beat
  time t_aw;
  time t_b;
  bit b_done;
  bit optional;  // may or may not have reached DRAM
  logic [AXI_STRB_W-1:0] strb;
  logic [AXI_DATA_W-1:0] data;

  // This write is known to take effect after other.
  function bit after(fy_wr_rec other);
    if (port == other.port) return seq > other.seq;
    return other.b_done && other.t_b < t_aw;
  endfunction
endclass

typedef region_t [NUM_REGIONS-1:0] fy_region_table_t;

typedef enum int {
  REGION_FAIL   = 0,
  REGION_PASS   = 1,
  REGION_EITHER = 2
} fy_region_result_e;

// Transaction-level image of DRAM, port regions and admitted bytes.
class fy_ref_model;
  // MEMORY IMAGE
  fy_wr_rec blocks[logic [BURST_ADDR_W-1:0]][$];
  fy_wr_rec before_reset[logic [BURST_ADDR_W-1:0]][$];  // image at the last controller reset
  int unsigned prune_length = 8;
  longint unsigned bytes_read;  // bytes compared by check_read
  longint unsigned bytes_defined;  // of which had a value the read had to match

  // WHOLE-REQUEST SEARCH
  int unsigned order_step_limit = 50000;  // search steps per beat
  int unsigned order_steps;
  longint unsigned order_checks;  // beats with a write record the search explained
  longint unsigned order_mixed;  // of which needed two or more writes
  longint unsigned order_free;  // beats that met two unordered writes sharing a byte
  fy_wr_rec order_recs[$];
  bit order_must[$];  // B before the AR and not optional
  logic [AXI_DATA_W-1:0] order_seen;
  bit order_dead[logic [127:0]];  // states already refuted

  // REGIONS
  // Every register write makes a new version. A version may still be used
  // for region_latency after its successor was written, because the
  // configuration reaches the ports through a clock crossing.
  fy_region_table_t region_versions[MAX_PORTS][$];
  time region_times[MAX_PORTS][$];
  time region_latency = 2us;

  // SHARE ACCOUNTING
  time share_window = 10us;
  longint unsigned share_bytes[MAX_PORTS][longint unsigned];

  function new();
    bytes_read = 0;
    bytes_defined = 0;
    order_checks = 0;
    order_mixed = 0;
    order_free = 0;
    for (int port = 0; port < MAX_PORTS; port++) reset_regions(port, 0);
  endfunction

  // REGIONS
  function void reset_regions(int port, time now);
    fy_region_table_t table_value;
    table_value = '0;
    table_value[0].enable = 1'b1;
    table_value[0].read_ok = 1'b1;
    table_value[0].write_ok = 1'b1;
    table_value[0].base = '0;
    table_value[0].limit = '1;
    region_versions[port].push_back(table_value);
    region_times[port].push_back(now);
  endfunction

  function void write_region_base(int port, int n, logic [31:0] value, time now);
    fy_region_table_t table_value;
    table_value = region_versions[port][$];
    table_value[n].base = value[REGION_PAGE_W-1:0];
    table_value[n].enable = value[28];
    table_value[n].read_ok = value[29];
    table_value[n].write_ok = value[30];
    region_versions[port].push_back(table_value);
    region_times[port].push_back(now);
  endfunction

  function void write_region_limit(int port, int n, logic [31:0] value, time now);
    fy_region_table_t table_value;
    table_value = region_versions[port][$];
    table_value[n].limit = value[REGION_PAGE_W-1:0];
    region_versions[port].push_back(table_value);
    region_times[port].push_back(now);
  endfunction

  static function bit region_table_pass(fy_region_table_t table_value, logic [AXI_ADDR_W-1:0] addr,
                                        bit write);
    logic [REGION_PAGE_W-1:0] page;
    page = addr[AXI_ADDR_W-1:12];
    for (int n = 0; n < NUM_REGIONS; n++) begin
      if (table_value[n].enable && page >= table_value[n].base && page <= table_value[n].limit &&
          (write ? table_value[n].write_ok : table_value[n].read_ok)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Outcome of the region check of one beat made at some time in [t_from, t_to].
  function fy_region_result_e region_check(int port, logic [AXI_ADDR_W-1:0] addr, bit write,
                                           time t_from, time t_to);
    bit  any_pass;
    bit  any_fail;
    bit  pass;
    time t_end;
    any_pass = 0;
    any_fail = 0;
    for (int k = 0; k < region_versions[port].size(); k++) begin
      t_end = (k + 1 < region_times[port].size()) ? region_times[port][k+1] + region_latency : 0;
      if (region_times[port][k] > t_to) continue;
      if (k + 1 < region_times[port].size() && t_end < t_from) continue;
      pass = region_table_pass(region_versions[port][k], addr, write);
      if (pass) any_pass = 1;
      else any_fail = 1;
    end
    if (any_pass && any_fail) return REGION_EITHER;
    return any_pass ? REGION_PASS : REGION_FAIL;
  endfunction

  // MEMORY IMAGE
  function void add_write(fy_wr_rec rec, logic [BURST_ADDR_W-1:0] block, time oldest_read);
    blocks[block].push_back(rec);
    if (blocks[block].size() > prune_length) prune(block, oldest_read);
  endfunction

  function void remove_write(fy_wr_rec rec, logic [BURST_ADDR_W-1:0] block);
    if (!blocks.exists(block)) return;
    foreach (blocks[block][k]) begin
      if (blocks[block][k] == rec) begin
        blocks[block].delete(k);
        return;
      end
    end
  endfunction

  // Drop writes that no read can see any more: every byte is overwritten by
  // a later write whose B came before the oldest read still outstanding.
  function void prune(logic [BURST_ADDR_W-1:0] block, time oldest_read);
    fy_wr_rec keep[$];
    fy_wr_rec rec;
    fy_wr_rec later;
    bit covered;
    bit hidden;
    foreach (blocks[block][k]) begin
      rec = blocks[block][k];
      hidden = rec.b_done;
      for (int b = 0; b < BURST_BYTES && hidden; b++) begin
        if (!rec.strb[b]) continue;
        covered = 0;
        foreach (blocks[block][j]) begin
          later = blocks[block][j];
          if (j != k && !later.optional && later.b_done && later.t_b < oldest_read &&
              later.strb[b] && later.after(
                  rec
              )) begin
            covered = 1;
            break;
          end
        end
        if (!covered) hidden = 0;
      end
      if (!hidden) keep.push_back(rec);
    end
    blocks[block] = keep;
  endfunction

  // Empty string when data is a value the ordering rules allow for a read of
  // block whose AR handshake was at t_ar and whose beat handshake was at t_r.
  function string check_read(logic [BURST_ADDR_W-1:0] block, time t_ar, time t_r,
                             logic [AXI_DATA_W-1:0] data);
    fy_wr_rec rec;
    fy_wr_rec other;
    bit defined;
    bit matched;
    bit candidate;
    bit dominated;
    logic [7:0] seen;
    string allowed;
    bytes_read += BURST_BYTES;
    if (!blocks.exists(block)) return "";
    for (int b = 0; b < BURST_BYTES; b++) begin
      seen = data[b*8+:8];
      defined = 0;
      matched = 0;
      allowed = "";
      foreach (blocks[block][k]) begin
        rec = blocks[block][k];
        if (!rec.strb[b]) continue;
        candidate = 0;
        if (rec.b_done && rec.t_b < t_ar) begin
          dominated = 0;
          foreach (blocks[block][j]) begin
            other = blocks[block][j];
            if (j != k && other.strb[b] && !other.optional && other.b_done && other.t_b < t_ar &&
                other.after(
                    rec
                )) begin
              dominated = 1;
              break;
            end
          end
          if (!dominated) begin
            candidate = 1;
            if (!rec.optional) defined = 1;
          end
        end else if (rec.t_aw < t_r) begin
          candidate = 1;
        end
        if (candidate) begin
          allowed = {allowed, $sformatf(" %02h", rec.data[b*8+:8])};
          if (rec.data[b*8+:8] === seen) matched = 1;
        end
      end
      if (defined) bytes_defined++;
      if (defined && !matched) begin
        return $sformatf("byte %0d is %02h, allowed%s", b, seen, allowed);
      end
    end
    return check_whole(block, t_ar, t_r, data);
  endfunction

  // WHOLE REQUESTS
  // Every byte may be allowed on its own while the block as a whole mixes two
  // writes. The block must be the result of some writes, each applied whole,
  // in an order the ordering rules allow. The search takes the write applied
  // last off the seen data, then the one before it, until every byte is
  // explained or left with data older than every record.
  function string check_whole(logic [BURST_ADDR_W-1:0] block, time t_ar, time t_r,
                              logic [AXI_DATA_W-1:0] data);
    fy_wr_rec rec;
    logic [63:0] all_recs;
    int unsigned explained_by;
    order_recs.delete();
    order_must.delete();
    order_dead.delete();
    foreach (blocks[block][k]) begin
      rec = blocks[block][k];
      if (rec.b_done && rec.t_b < t_ar) begin
        order_recs.push_back(rec);
        order_must.push_back(!rec.optional);
      end else if (rec.t_aw < t_r) begin
        order_recs.push_back(rec);
        order_must.push_back(1'b0);
      end
    end
    if (order_recs.size() == 0) return "";
    if (order_recs.size() > 64) begin
      return $sformatf("whole-request check undecided, %0d writes to the block", order_recs.size());
    end
    all_recs = '0;
    foreach (order_recs[k]) all_recs[k] = 1'b1;
    if (has_free_pair()) order_free++;
    order_seen   = data;
    order_steps  = 0;
    explained_by = 0;
    if (peel(all_recs, '0, '1, explained_by)) begin
      order_checks++;
      if (explained_by > 1) order_mixed++;
      return "";
    end
    if (order_steps > order_step_limit) begin
      return $sformatf("whole-request check undecided after %0d steps", order_steps);
    end
    if ($test$plusargs("order_debug")) begin
      $display("order_debug AR %0t R %0t seen %h", t_ar, t_r, data);
      foreach (order_recs[k]) begin
        $display("order_debug p%0d seq %0h aw %0t b %0t done %0b opt %0b must %0b strb %h data %h",
                 order_recs[k].port, order_recs[k].seq, order_recs[k].t_aw, order_recs[k].t_b,
                 order_recs[k].b_done, order_recs[k].optional, order_must[k], order_recs[k].strb,
                 order_recs[k].data);
      end
    end
    return $sformatf(
        "no order of whole write requests gives this block (%0d candidates:%s)",
        order_recs.size(),
        describe_candidates()
    );
  endfunction

  // One search step. remaining holds writes not yet placed, applied those
  // placed after them, and open the bytes no placed write explains.
  function bit peel(logic [63:0] remaining, logic [63:0] applied, logic [AXI_STRB_W-1:0] open,
                    inout int unsigned explained_by);
    logic [63:0] next;
    logic [AXI_STRB_W-1:0] bytes;
    logic [127:0] state;
    bit possible;
    bit settled;
    if (open == '0) return 1'b1;

    // A write whose bytes are all explained, with no remaining write ordered
    // after it, is placed now. It is left out where allowed, because a write
    // left out constrains the search less than one applied.
    do begin
      settled = 1'b0;
      for (int k = 0; k < order_recs.size(); k++) begin
        if (!remaining[k] || (order_recs[k].strb & open) != '0 || any_after(remaining, k)) continue;
        remaining[k] = 1'b0;
        if (!droppable(k, applied)) applied[k] = 1'b1;
        settled = 1'b1;
      end
    end while (settled);

    state = {remaining, applied};
    if (order_dead.exists(state)) return 1'b0;
    order_steps++;
    if (order_steps > order_step_limit) return 1'b0;

    // Write k placed last of those remaining, so every write ordered after it
    // is left out. A write with all bytes explained shows nothing and is
    // itself left out where allowed.
    for (int k = 0; k < order_recs.size(); k++) begin
      if (!remaining[k]) continue;
      bytes = order_recs[k].strb & open;
      if (bytes != '0 && !same_bytes(order_recs[k].data, order_seen, bytes)) continue;
      possible = 1'b1;
      for (int j = 0; j < order_recs.size() && possible; j++) begin
        if (j != k && remaining[j] && order_recs[j].after(
                order_recs[k]
            ) && !droppable(
                j, applied
            )) begin
          possible = 1'b0;
        end
      end
      if (!possible) continue;
      next = applied;
      if (bytes != '0 || !droppable(k, applied)) next[k] = 1'b1;
      if (peel(drop_after(remaining, k), next, open & ~order_recs[k].strb, explained_by)) begin
        if (bytes != '0) explained_by++;
        return 1'b1;
      end
    end

    // Open bytes keep older data, so every remaining write on them was not applied
    possible = 1'b1;
    for (int k = 0; k < order_recs.size() && possible; k++) begin
      if (remaining[k] && (order_recs[k].strb & open) != '0 && !droppable(k, applied)) begin
        possible = 1'b0;
      end
    end
    if (possible) return 1'b1;
    order_dead[state] = 1'b1;
    return 1'b0;
  endfunction

  function bit any_after(logic [63:0] remaining, int k);
    for (int j = 0; j < order_recs.size(); j++) begin
      if (j != k && remaining[j] && order_recs[j].after(order_recs[k])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit has_free_pair();
    for (int k = 0; k < order_recs.size(); k++) begin
      for (int j = k + 1; j < order_recs.size(); j++) begin
        if ((order_recs[k].strb & order_recs[j].strb) != '0 && !order_recs[k].after(
                order_recs[j]
            ) && !order_recs[j].after(
                order_recs[k]
            )) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // A write may be left out when its B did not have to precede the read and
  // no write placed later depends on it. A cut write depends on nothing.
  function bit droppable(int k, logic [63:0] applied);
    if (order_must[k]) return 1'b0;
    if (order_recs[k].optional) return 1'b1;
    for (int j = 0; j < order_recs.size(); j++) begin
      if (applied[j] && order_recs[j].after(order_recs[k])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function logic [63:0] drop_after(logic [63:0] remaining, int k);
    logic [63:0] next;
    next = remaining;
    next[k] = 1'b0;
    for (int j = 0; j < order_recs.size(); j++) begin
      if (next[j] && order_recs[j].after(order_recs[k])) next[j] = 1'b0;
    end
    return next;
  endfunction

  static function bit same_bytes(logic [AXI_DATA_W-1:0] a, logic [AXI_DATA_W-1:0] b,
                                 logic [AXI_STRB_W-1:0] bytes);
    for (int n = 0; n < AXI_STRB_W; n++) begin
      if (bytes[n] && a[n*8+:8] !== b[n*8+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function string describe_candidates();
    string text;
    text = "";
    foreach (order_recs[k]) begin
      text = {
        text,
        $sformatf(
            " p%0d seq %0h strb %08h", order_recs[k].port, order_recs[k].seq, order_recs[k].strb
        )
      };
      if (!order_must[k]) text = {text, " (may be absent)"};
    end
    return text;
  endfunction

  // Controller reset: DRAM is initialized again. The image is kept for the
  // reads the port may still answer OKAY after the fall.
  function void clear_memory();
    before_reset = blocks;
    blocks.delete();
  endfunction

  function string check_read_before_reset(logic [BURST_ADDR_W-1:0] block, time t_ar, time t_r,
                                          logic [AXI_DATA_W-1:0] data);
    fy_wr_rec current[$];
    bit had_current;
    string result;
    had_current = blocks.exists(block);
    if (had_current) current = blocks[block];
    if (before_reset.exists(block)) blocks[block] = before_reset[block];
    else blocks.delete(block);
    result = check_read(block, t_ar, t_r, data);
    if (had_current) blocks[block] = current;
    else blocks.delete(block);
    return result;
  endfunction

  // SHARE ACCOUNTING
  function void count_bytes(int port, int unsigned bytes, time now);
    longint unsigned window;
    window = longint'(now / share_window);
    if (!share_bytes[port].exists(window)) share_bytes[port][window] = 0;
    share_bytes[port][window] += longint'(bytes);
  endfunction

  function longint unsigned window_bytes(int port, longint unsigned window);
    return share_bytes[port].exists(window) ? share_bytes[port][window] : 0;
  endfunction

  // Fraction of the bytes of one window that port moved, over every port
  // counted, the real-time port of P3RT included.
  function real window_share(int port, longint unsigned window);
    longint unsigned total;
    total = 0;
    for (int other = 0; other < MAX_PORTS; other++) total += window_bytes(other, window);
    return (total == 0) ? 0.0 : real'(window_bytes(port, window)) / real'(total);
  endfunction
endclass
