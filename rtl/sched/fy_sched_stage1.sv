// Stage one of the pick: each bank's oldest eligible hits and miss, registered.
module fy_sched_stage1
  import fy_pkg::*;
  import fy_sched_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  port_cfg_t      [MAX_PORTS-1:0]            port_cfg_i,
    input  queue_entry_t   [    DEPTH-1:0]            entry_i,
    input  logic           [    DEPTH-1:0][DEPTH-1:0] older_i,
    input  sched_bank_t    [NUM_BANKS-1:0]            bank_i,
    input  logic                                      dir_write_i,
    output sched_cand_t    [NUM_BANKS-1:0]            cand_o,
    output sched_dir_sum_t                            dir_sum_o
);

  `include "fy_assert.svh"

  localparam int unsigned TreeWidth = 1 << $clog2(DEPTH);

  // Returns {two or more set, any set}, as a balanced tree.
  function automatic logic [1:0] any_many(input logic [DEPTH-1:0] bits);
    logic [TreeWidth-1:0] any_level;
    logic [TreeWidth-1:0] many_level;
    any_level  = TreeWidth'(bits);
    many_level = '0;
    for (int width = TreeWidth >> 1; width >= 1; width = width >> 1) begin
      for (int k = 0; k < width; k++) begin
        many_level[k] = many_level[2*k] | many_level[2*k+1] | (any_level[2*k] & any_level[2*k+1]);
        any_level[k]  = any_level[2*k] | any_level[2*k+1];
      end
    end
    return {many_level[0], any_level[0]};
  endfunction

  // PER-ENTRY CLASSIFICATION
  logic [DEPTH-1:0][BANK_W-1:0] entry_bank;
  logic [DEPTH-1:0]             row_match;
  logic [DEPTH-1:0]             pending;
  logic [DEPTH-1:0]             urgent;
  logic [DEPTH-1:0]             hit;
  logic [DEPTH-1:0]             hit_other;
  logic [DEPTH-1:0]             miss;
  logic [DEPTH-1:0]             miss_any;
  logic [DEPTH-1:0]             current;
  logic [DEPTH-1:0]             read_waiting;
  logic [DEPTH-1:0]             owns_row;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_bank[i] = bank_index(entry_i[i].bg, entry_i[i].bank);
      row_match[i] = bank_i[entry_bank[i]].open && (bank_i[entry_bank[i]].row == entry_i[i].row);
      pending[i] = entry_i[i].valid && !entry_i[i].issued && entry_i[i].eligible;
      urgent[i] = entry_i[i].valid && entry_i[i].urgent;
      current[i] = (entry_i[i].write == dir_write_i) || urgent[i];
      hit[i] = pending[i] && row_match[i] && (entry_i[i].write == dir_write_i);
      hit_other[i] = pending[i] && row_match[i] && (entry_i[i].write != dir_write_i);
      miss[i] = pending[i] && !row_match[i] && current[i];
      miss_any[i] = pending[i] && !row_match[i];
      read_waiting[i] = entry_i[i].valid && !entry_i[i].write && !entry_i[i].issued;
      owns_row[i] = pending[i] && row_match[i] && bank_i[entry_bank[i]].owned &&
          (bank_i[entry_bank[i]].owner == QUEUE_IDX_W'(i));
    end
  end

  // PRECEDENCE
  // Entry j goes ahead of entry i when it is urgent and i is not, or when both
  // are in the same urgency class and j is older. Among misses, those of the
  // current direction go first, so a bank offers a miss of the other
  // direction only when it has nothing else to open.
  logic [DEPTH-1:0][DEPTH-1:0] same_bank;
  logic [DEPTH-1:0][DEPTH-1:0] ahead;
  logic [DEPTH-1:0][DEPTH-1:0] miss_ahead;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        same_bank[i][j] = (entry_bank[i] == entry_bank[j]);
        ahead[i][j] = (i != j) && ((urgent[j] && !urgent[i]) ||
                                   ((urgent[j] == urgent[i]) && older_i[i][j]));
        miss_ahead[i][j] = (i != j) && ((current[j] && !current[i]) ||
                                        ((current[j] == current[i]) && ahead[i][j]));
      end
    end
  end

  // WINNERS
  logic [DEPTH-1:0] hit_first;
  logic [DEPTH-1:0] hit_second;
  logic [DEPTH-1:0] miss_first;
  logic [DEPTH-1:0] older_miss;
  logic [DEPTH-1:0] hit_oldest;
  logic [DEPTH-1:0] miss_oldest;
  logic [DEPTH-1:0] read_oldest;
  logic [DEPTH-1:0] owner_oldest;

  always_comb begin
    logic [1:0] hit_local;
    for (int i = 0; i < DEPTH; i++) begin
      hit_local       = any_many(ahead[i] & hit & same_bank[i]);
      hit_first[i]    = hit[i] && !hit_local[0];
      hit_second[i]   = hit[i] && hit_local[0] && !hit_local[1];
      miss_first[i]   = miss_any[i] && !(|(miss_ahead[i] & miss_any & same_bank[i]));
      older_miss[i]   = |(older_i[i] & miss & same_bank[i]);
      hit_oldest[i]   = hit[i] && !(|(ahead[i] & hit));
      miss_oldest[i]  = miss[i] && !(|(ahead[i] & miss));
      read_oldest[i]  = read_waiting[i] && !(|(older_i[i] & read_waiting));
      owner_oldest[i] = owns_row[i] && !(|(older_i[i] & owns_row));
    end
  end

  // FIELD COLUMNS
  // Each field is turned into one vector per bit, so a one-hot select is a
  // wide AND-OR per bit.
  logic [QUEUE_IDX_W-1:0][DEPTH-1:0] idx_bits;
  logic [      COL_W-1:0][DEPTH-1:0] col_bits;
  logic [      ROW_W-1:0][DEPTH-1:0] row_bits;
  logic [     PORT_W-1:0][DEPTH-1:0] port_bits;
  logic [      DEPTH-1:0]            write_bits;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int k = 0; k < QUEUE_IDX_W; k++) begin
        idx_bits[k][i] = i[k];
      end
      for (int k = 0; k < COL_W; k++) begin
        col_bits[k][i] = entry_i[i].col[k];
      end
      for (int k = 0; k < ROW_W; k++) begin
        row_bits[k][i] = entry_i[i].row[k];
      end
      for (int k = 0; k < PORT_W; k++) begin
        port_bits[k][i] = entry_i[i].port[k];
      end
      write_bits[i] = entry_i[i].write;
    end
  end

  // PER-BANK SELECT
  sched_cand_t [NUM_BANKS-1:0]            cand_d;
  logic        [NUM_BANKS-1:0][DEPTH-1:0] first_sel;
  logic        [NUM_BANKS-1:0][DEPTH-1:0] second_sel;
  logic        [NUM_BANKS-1:0][DEPTH-1:0] miss_sel;

  always_comb begin
    logic [ DEPTH-1:0] in_bank;
    logic [ DEPTH-1:0] sel_first;
    logic [ DEPTH-1:0] sel_second;
    logic [ DEPTH-1:0] sel_miss;
    logic [PORT_W-1:0] first_port;
    logic [PORT_W-1:0] second_port;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < DEPTH; i++) begin
        in_bank[i] = entry_i[i].valid && (entry_bank[i] == BANK_W'(b));
      end
      first_sel[b] = hit_first & in_bank;
      second_sel[b] = hit_second & in_bank;
      miss_sel[b] = miss_first & in_bank;
      sel_first = first_sel[b];
      sel_second = second_sel[b];
      sel_miss = miss_sel[b];

      cand_d[b] = '0;
      cand_d[b].first.valid = |sel_first;
      cand_d[b].first.urgent = |(sel_first & urgent);
      cand_d[b].first.write = |(sel_first & write_bits);
      cand_d[b].second.valid = |sel_second;
      cand_d[b].second.urgent = |(sel_second & urgent);
      cand_d[b].second.write = |(sel_second & write_bits);
      cand_d[b].miss.valid = |sel_miss;
      cand_d[b].miss.urgent = |(sel_miss & urgent);
      cand_d[b].miss.write = |(sel_miss & write_bits);
      for (int k = 0; k < QUEUE_IDX_W; k++) begin
        cand_d[b].first.idx[k]  = |(sel_first & idx_bits[k]);
        cand_d[b].second.idx[k] = |(sel_second & idx_bits[k]);
        cand_d[b].miss.idx[k]   = |(sel_miss & idx_bits[k]);
      end
      for (int k = 0; k < COL_W; k++) begin
        cand_d[b].first.col[k]  = |(sel_first & col_bits[k]);
        cand_d[b].second.col[k] = |(sel_second & col_bits[k]);
      end
      for (int k = 0; k < ROW_W; k++) begin
        cand_d[b].miss.row[k] = |(sel_miss & row_bits[k]);
      end
      for (int k = 0; k < PORT_W; k++) begin
        first_port[k]  = |(sel_first & port_bits[k]);
        second_port[k] = |(sel_second & port_bits[k]);
      end
      cand_d[b].first.cap = port_cfg_i[first_port].hit_cap;
      cand_d[b].second.cap = port_cfg_i[second_port].hit_cap;
      cand_d[b].older_miss = |(sel_first & older_miss);
      // The owner of the open row counts as a hit in either direction, so no
      // queue or refresh PRE closes the row before its column command.
      cand_d[b].any_hit = |((hit | owns_row) & in_bank);
      cand_d[b].any_hit_other = |(hit_other & in_bank);
      cand_d[b].any_entry = |in_bank;
      cand_d[b].oldest_hit = |(hit_oldest & in_bank);
      cand_d[b].oldest_miss = |(miss_oldest & in_bank);
    end
  end

  // DIRECTION SUMMARY
  sched_dir_sum_t dir_sum_d;

  always_comb begin
    logic [DEPTH-1:0] read_ready;
    logic [DEPTH-1:0] write_ready;
    for (int i = 0; i < DEPTH; i++) begin
      read_ready[i]  = read_waiting[i] && entry_i[i].eligible;
      write_ready[i] = entry_i[i].valid && entry_i[i].write && entry_i[i].eligible;
    end
    dir_sum_d                     = '0;
    dir_sum_d.read_eligible       = |read_ready;
    dir_sum_d.write_eligible      = |write_ready;
    dir_sum_d.urgent_read         = |(read_ready & urgent);
    dir_sum_d.urgent_write        = |(write_ready & urgent);
    dir_sum_d.read_blocked        = |(read_waiting & ~read_ready);
    dir_sum_d.oldest_read_blocked = |(read_oldest & ~read_ready);
    dir_sum_d.owner_read          = |(owner_oldest & ~write_bits);
    dir_sum_d.owner_write         = |(owner_oldest & write_bits);
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_o    <= '0;
      dir_sum_o <= '0;
    end else begin
      cand_o    <= cand_d;
      dir_sum_o <= dir_sum_d;
    end
  end

  // ASSERTIONS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_assert_bank
    `FY_ASSERT(a_first_unique, $onehot0(first_sel[b]), clk_i, rst_ni)
    `FY_ASSERT(a_second_unique, $onehot0(second_sel[b]), clk_i, rst_ni)
    `FY_ASSERT(a_miss_unique, $onehot0(miss_sel[b]), clk_i, rst_ni)
    `FY_ASSERT(a_second_needs_first, cand_o[b].second.valid |-> cand_o[b].first.valid, clk_i,
               rst_ni)
    `FY_ASSERT(a_second_differs,
               cand_o[b].second.valid |-> (cand_o[b].second.idx != cand_o[b].first.idx), clk_i,
               rst_ni)
    `FY_ASSERT(a_miss_urgent_valid, cand_o[b].miss.urgent |-> cand_o[b].miss.valid, clk_i, rst_ni)
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_assert_entry
    `FY_ASSERT(a_age_irreflexive, entry_i[i].valid |-> !older_i[i][i], clk_i, rst_ni)
  end

  `FY_ASSERT(a_one_oldest_owner, $onehot0(owner_oldest), clk_i, rst_ni)

endmodule
