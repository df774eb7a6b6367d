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
  int unsigned prune_length = 8;
  longint unsigned bytes_read;  // bytes compared by check_read
  longint unsigned bytes_defined;  // of which had a value the read had to match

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
    return "";
  endfunction

  // Controller reset: DRAM is initialized again.
  function void clear_memory();
    blocks.delete();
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
endclass
