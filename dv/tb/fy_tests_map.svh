// Placement of AXI blocks at the PHY against a reference of the address map.

// ADDRESS MAP REFERENCE
// From the Fayal-LPDDRC interface specification, section Address map: channel
// from bit 8, bank group from [7:6], bank from [15:14], row from [31:16] and
// the column in bursts from {[13:9], [5]}. With HASH_EN the bank and the bank
// group are XORed with pairs of row bits, and the channel never is.
typedef struct {
  int channel;
  dram_addr_t dram;
} fy_map_loc_t;

function automatic fy_map_loc_t fy_map_reference(logic [AXI_ADDR_W-1:0] addr, bit hash);
  fy_map_loc_t loc;
  logic [ROW_W-1:0] row;
  row = addr[31:16];
  loc.channel = int'(addr[8]);
  loc.dram.row = row;
  loc.dram.bank = addr[15:14];
  loc.dram.bg = addr[7:6];
  loc.dram.col = {addr[13:9], addr[5]};
  if (hash) begin
    loc.dram.bank ^= row[1:0] ^ row[5:4] ^ row[9:8] ^ row[13:12];
    loc.dram.bg ^= row[3:2] ^ row[7:6] ^ row[11:10] ^ row[15:14];
  end
  return loc;
endfunction

function automatic string fy_map_describe(int channel, dram_addr_t dram);
  return $sformatf("ch%0d bg%0d ba%0d row %04h col %0d", channel, dram.bg, dram.bank, dram.row,
                   dram.col);
endfunction

// ADDRESS MAP AT THE PHY
// Runs once with CTRL.HASH_EN clear and once with it set. HASH_EN is changed
// only once every request of the first round has left the block. Each round
// writes unique data to a set of blocks through every port that can write:
// block zero and a random block, each with every address bit from 5 to 31
// flipped alone, and random INCR bursts of one to four beats. Every block is
// read back, by every port in turn, and the reference model checks its
// data. The device models are then read by backdoor: every written block
// must sit, with its bytes, exactly at the channel, bank group, bank, row and
// column of the reference map, and no other written location of either
// channel may hold its data.
class fy_test_addr_map extends fy_test;
  localparam int FirstMapBit = BURST_OFFSET_W;
  localparam int RandomBursts = 24;
  localparam int MaxBurstBeats = 4;
  localparam time WriteLimit = 200us;

  logic [AXI_ADDR_W-1:0] blocks[$];
  logic [AXI_DATA_W-1:0] block_data[$];
  bit taken[logic [AXI_ADDR_W-1:0]];
  int unsigned placed;
  int unsigned misplaced;
  int unsigned duplicated;

  function new(fy_tb_env env);
    super.new(env);
    min_checked = 200;
    placed = 0;
    misplaced = 0;
    duplicated = 0;
  endfunction

  static function logic [AXI_ADDR_W-1:0] block_of(logic [AXI_ADDR_W-1:0] addr);
    return addr & ~AXI_ADDR_W'(BURST_BYTES - 1);
  endfunction

  function bit add_block(logic [AXI_ADDR_W-1:0] addr);
    if (taken.exists(block_of(addr))) return 0;
    taken[block_of(addr)] = 1;
    blocks.push_back(block_of(addr));
    return 1;
  endfunction

  // A base block and the blocks that differ from it in one mapped bit.
  function void add_single_bits(logic [AXI_ADDR_W-1:0] base);
    void'(add_block(base));
    for (int b = FirstMapBit; b < AXI_ADDR_W; b++) void'(add_block(base ^ (AXI_ADDR_W'(1) << b)));
  endfunction

  // Start and length of a random burst whose blocks are all new.
  function void draw_burst(output logic [AXI_ADDR_W-1:0] start, output int beats);
    bit fresh;
    do begin
      start = block_of($urandom);
      beats = fy_urand_range(1, MaxBurstBeats);
      if (int'(start[11:0]) + beats * BURST_BYTES > 4096) beats = (4096 - int'(start[11:0])) / 32;
      fresh = 1;
      for (int k = 0; k < beats; k++) begin
        if (taken.exists(start + AXI_ADDR_W'(k * BURST_BYTES))) fresh = 0;
      end
    end while (!fresh);
  endfunction

  function int unsigned write_count();
    return env.device[0].n_wr + env.device[1].n_wr;
  endfunction

  task run_round(bit hash);
    fy_axi_txn txn;
    fy_axi_txn bursts[$];
    logic [AXI_ADDR_W-1:0] start;
    int beats;
    int first_burst_block;
    int port;
    int unsigned writes_before;
    time started;

    blocks.delete();
    block_data.delete();
    taken.delete();

    // Blocks of the round
    add_single_bits('0);
    add_single_bits(block_of($urandom));
    first_burst_block = blocks.size();
    for (int n = 0; n < RandomBursts; n++) begin
      draw_burst(start, beats);
      txn = new();
      txn.write = 1;
      txn.id = AXI_ID_W'(16 + n % 8);
      txn.addr = start;
      txn.len = AXI_LEN_W'(beats - 1);
      txn.fill_payload(0);
      bursts.push_back(txn);
      for (int k = 0; k < beats; k++) void'(add_block(start + AXI_ADDR_W'(k * BURST_BYTES)));
    end
    fy_tb_log::info("addr-map", $sformatf(
                    "HASH_EN %0b: %0d blocks, %0d of them in %0d bursts",
                    hash,
                    blocks.size(),
                    blocks.size() - first_burst_block,
                    bursts.size()
                    ));

    // Writes
    writes_before = write_count();
    for (int k = 0; k < first_burst_block; k++) begin
      block_data.push_back(fy_random_data());
      env.write_block(env.writer(k % env.num_ports), blocks[k], block_data[k], AXI_ID_W'(k % 16),
                      0);
    end
    foreach (bursts[n]) begin
      foreach (bursts[n].wdata[k]) block_data.push_back(bursts[n].wdata[k]);
      env.master[env.writer(n % env.num_ports)].submit(bursts[n]);
    end
    env.wait_all_idle();

    // Reads by every port in turn
    foreach (blocks[k]) begin
      port = (k + 1) % env.num_ports;
      env.read_block(port, blocks[k], txn, AXI_ID_W'(k % 16), 0);
    end
    env.wait_all_idle();

    // Every write at the PHY
    started = $time;
    while (write_count() - writes_before < blocks.size() && $time - started < WriteLimit) #100ns;
    #200ns;
    if (write_count() - writes_before != blocks.size()) begin
      fy_tb_log::error("addr-map", $sformatf(
                       "HASH_EN %0b: %0d WR at the PHY for %0d blocks",
                       hash,
                       write_count() - writes_before,
                       blocks.size()
                       ));
    end
    check_placement(hash);
  endtask

  function void check_placement(bit hash);
    fy_map_loc_t want;
    logic [AXI_DATA_W-1:0] stored;
    dram_addr_t found[NUM_CHANNELS][$];
    bit written;
    string seen;
    int copies;
    foreach (blocks[k]) begin
      want = fy_map_reference(blocks[k], hash);
      stored = env.device[want.channel].backdoor_read(want.dram.bg, want.dram.bank, want.dram.row,
                                                      want.dram.col, written);
      copies = 0;
      seen = "";
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        env.device[ch].backdoor_find(block_data[k], found[ch]);
        foreach (found[ch][n]) begin
          copies++;
          seen = {seen, " ", fy_map_describe(ch, found[ch][n])};
        end
      end
      if (!written || stored !== block_data[k]) begin
        misplaced++;
        fy_tb_log::error("addr-map", $sformatf(
                         "HASH_EN %0b block %08h: expected at %s, %0s; data found at:%s",
                         hash,
                         blocks[k],
                         fy_map_describe(
                             want.channel, want.dram
                         ),
                         written ? "which holds other bytes" : "which was never written",
                         (seen == "") ? " nowhere" : seen
                         ));
      end else begin
        placed++;
      end
      if (copies > 1) begin
        duplicated++;
        fy_tb_log::error("addr-map", $sformatf(
                         "HASH_EN %0b block %08h: data at %0d locations:%s, expected only %s",
                         hash,
                         blocks[k],
                         copies,
                         seen,
                         fy_map_describe(
                             want.channel, want.dram
                         )
                         ));
      end
    end
  endfunction

  virtual task body();
    logic [31:0] value;
    int unsigned first_round;

    env.bringup(0);
    run_round(0);
    first_round = placed;

    // Hash on, with no request left in the block
    env.set_ctrl(env.ctrl_value | CTRL_HASH_EN);
    env.reg_read(REG_CTRL, value);
    if (value !== env.ctrl_value) begin
      fy_tb_log::error("addr-map", $sformatf(
                       "CTRL reads %08h after writing %08h", value, env.ctrl_value));
    end
    #2us;
    run_round(1);

    $display(
        "%0t FIGURE addr-map: %0d blocks at the reference location with HASH_EN 0, %0d with HASH_EN 1, %0d misplaced, %0d with more than one copy",
        $time, first_round, placed - first_round, misplaced, duplicated);
    if (first_round == 0 || placed == first_round) begin
      fy_tb_log::error("addr-map", "a round placed no block");
    end
  endtask
endclass

// ADDRESS MAP TEST SELECTION
function automatic fy_test fy_make_map_test(string name, fy_tb_env env);
  fy_test_addr_map addr_map;
  case (name)
    "addr-map": begin
      addr_map = new(env);
      return addr_map;
    end
    default: return fy_make_spec2_test(name, env);
  endcase
endfunction
