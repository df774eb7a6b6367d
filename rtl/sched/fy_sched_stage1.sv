// Stage one of the pick: per-bank winner vectors over the queue, registered.
module fy_sched_stage1
  import fy_pkg::*;
  import fy_sched_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Row, column and slot are read only after the stage-two pick.
    /* verilator lint_off UNUSEDSIGNAL */
    input  queue_entry_t   [    DEPTH-1:0]            entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [    DEPTH-1:0][DEPTH-1:0] older_i,
    input  logic           [    DEPTH-1:0]            owner_i,
    input  logic                                      dir_write_i,
    input  logic                                      drain_i,
    input  logic                                      turn_i,
    input  logic                                      join_i,
    output sched_cand_t    [NUM_BANKS-1:0]            cand_o,
    output logic           [    DEPTH-1:0]            first_o,
    output logic           [    DEPTH-1:0]            second_o,
    output logic           [    DEPTH-1:0]            second_urgent_o,
    output logic           [   PORT_W-1:0][DEPTH-1:0] second_port_o,
    output logic           [    DEPTH-1:0]            miss_o,
    output logic                                      hit_write_o,
    output sched_dir_sum_t                            dir_sum_o
);

  `include "fy_assert.svh"

  // PER-ENTRY CLASSIFICATION
  logic [    DEPTH-1:0][BANK_W-1:0] entry_bank;
  logic [    DEPTH-1:0]             valid;
  logic [    DEPTH-1:0]             write;
  logic [    DEPTH-1:0]             pending;
  logic [    DEPTH-1:0]             urgent;
  logic [    DEPTH-1:0]             urgent_entry;  // urgent, whether or not a drain holds it back
  logic [    DEPTH-1:0]             forcing;
  logic [    DEPTH-1:0]             drain_held;
  logic [    DEPTH-1:0]             read_ready;
  logic [    DEPTH-1:0]             write_ready;
  logic [    DEPTH-1:0]             hit;
  logic [    DEPTH-1:0]             hit_other;
  logic [    DEPTH-1:0]             miss;
  logic [    DEPTH-1:0]             miss_any;
  logic [    DEPTH-1:0]             current;
  logic [    DEPTH-1:0]             read_waiting;
  logic [    DEPTH-1:0]             owns_row;
  logic [NUM_BANKS-1:0]             write_bank_q;  // banks with an eligible write, one cycle old

  // DRAIN
  // In a drain an urgent read counts as a plain read in every bank that holds
  // an eligible write, so it neither takes the column nor closes a write row.
  // The bank flags come from the last cycle to keep them off the path to the
  // class ORs, so a write that has just gone still holds its bank one cycle.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      drain_held[i] = drain_i && !entry_i[i].write && |(entry_i[i].bank_oh & write_bank_q);
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_bank[i] = bank_index(entry_i[i].bg, entry_i[i].bank);
      valid[i] = entry_i[i].valid;
      write[i] = entry_i[i].write;
      pending[i] = entry_i[i].valid && !entry_i[i].issued && entry_i[i].eligible;
      urgent_entry[i] = entry_i[i].valid && entry_i[i].urgent;
      urgent[i] = urgent_entry[i] && !drain_held[i];
      forcing[i] = urgent[i] && entry_i[i].forcing;
      current[i] = (entry_i[i].write == dir_write_i) || forcing[i];
      hit[i] = pending[i] && entry_i[i].row_hit && (entry_i[i].write == dir_write_i);
      hit_other[i] = pending[i] && entry_i[i].row_hit && (entry_i[i].write != dir_write_i);
      miss[i] = pending[i] && !entry_i[i].row_hit && current[i];
      miss_any[i] = pending[i] && !entry_i[i].row_hit;
      read_waiting[i] = entry_i[i].valid && !entry_i[i].write && !entry_i[i].issued;
      owns_row[i] = pending[i] && entry_i[i].row_hit && owner_i[i];
      read_ready[i] = read_waiting[i] && entry_i[i].eligible;
      write_ready[i] = entry_i[i].valid && entry_i[i].write && entry_i[i].eligible;
    end
  end

  // PRECEDENCE
  // Urgent entries go ahead of the others and age orders each class, so a
  // winner is the oldest entry of the best class its bank holds. The bank
  // compare is symmetric and is built once per pair.
  logic [DEPTH-1:0][DEPTH-1:0] same_bank;
  logic [DEPTH-1:0][DEPTH-1:0] older_same;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      same_bank[i][i] = 1'b1;
      for (int j = i + 1; j < DEPTH; j++) begin
        same_bank[i][j] = (entry_bank[i] == entry_bank[j]);
        same_bank[j][i] = same_bank[i][j];
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      older_same[i] = older_i[i] & same_bank[i];
    end
  end

  // BANK CLASSES
  // Misses rank urgent in the current direction, then the rest of the current
  // direction, then the other one. Each entry looks up which classes its own
  // bank holds. A forcing entry counts
  // in the current direction whichever it is, but a deadline alone does not,
  // because a row opened for it without ownership would be closed again by
  // the current direction before its phase comes.
  logic [NUM_BANKS-1:0][DEPTH-1:0] in_bank;
  logic [NUM_BANKS-1:0]            bank_hit_urgent;
  logic [NUM_BANKS-1:0]            bank_miss_urgent;
  logic [NUM_BANKS-1:0]            bank_miss_forcing;
  logic [NUM_BANKS-1:0]            bank_miss_current;
  logic [    DEPTH-1:0]            hit_class;
  logic [    DEPTH-1:0]            miss_class;
  logic [    DEPTH-1:0]            hit_top;
  logic [    DEPTH-1:0]            miss_top;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        in_bank[b][i] = entry_i[i].bank_oh[b];
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_hit_urgent[b]   = |(hit & urgent & in_bank[b]);
      bank_miss_urgent[b]  = |(miss & urgent & in_bank[b]);
      bank_miss_forcing[b] = |(miss & forcing & in_bank[b]);
      bank_miss_current[b] = |(miss & in_bank[b]);
    end
    for (int i = 0; i < DEPTH; i++) begin
      hit_class[i] = hit[i] && (urgent[i] || !(|(entry_i[i].bank_oh & bank_hit_urgent)));
      miss_class[i] = miss_any[i] &&
          ((current[i] && (urgent[i] || !(|(entry_i[i].bank_oh & bank_miss_urgent)))) ||
           !(|(entry_i[i].bank_oh & bank_miss_current)));
    end

    // Channel-wide classes for the oldest hit and miss.
    hit_top  = hit & ((hit & urgent) != '0 ? urgent : '1);
    miss_top = miss & ((miss & urgent) != '0 ? urgent : '1);
  end

  // WINNERS
  // A winner is the entry of a set that no older entry of the same set
  // precedes, within its bank or within the channel. Each set has its own
  // reduction module. The second hit is the oldest of its bank's class once
  // the first is left out, so a bank with a single urgent hit offers no
  // second hit.
  logic [DEPTH-1:0] hit_first;
  logic [DEPTH-1:0] hit_rest;
  logic [DEPTH-1:0] hit_second;
  logic [DEPTH-1:0] miss_first;
  logic [DEPTH-1:0] older_miss;
  logic [DEPTH-1:0] hit_oldest;
  logic [DEPTH-1:0] miss_oldest;
  logic [DEPTH-1:0] read_oldest;
  logic [DEPTH-1:0] owner_oldest;
  logic [DEPTH-1:0] before_hit_first;
  logic [DEPTH-1:0] before_hit_second;
  logic [DEPTH-1:0] before_miss_first;
  logic [DEPTH-1:0] before_hit_oldest;
  logic [DEPTH-1:0] before_miss_oldest;
  logic [DEPTH-1:0] before_read_oldest;
  logic [DEPTH-1:0] before_owner_oldest;

  fy_sched_older #(
      .DEPTH(DEPTH)
  ) u_hit_first (
      .older_i(older_same),
      .set_i  (hit_class),
      .any_o  (before_hit_first)
  );

  fy_sched_older #(
      .DEPTH(DEPTH)
  ) u_hit_second (
      .older_i(older_same),
      .set_i  (hit_rest),
      .any_o  (before_hit_second)
  );

  fy_sched_older #(
      .DEPTH(DEPTH)
  ) u_miss_first (
      .older_i(older_same),
      .set_i  (miss_class),
      .any_o  (before_miss_first)
  );

  fy_sched_older #(
      .DEPTH(DEPTH)
  ) u_older_miss (
      .older_i(older_same),
      .set_i  (miss),
      .any_o  (older_miss)
  );

  fy_sched_older #(
      .DEPTH(DEPTH)
  ) u_hit_oldest (
      .older_i(older_i),
      .set_i  (hit_top),
      .any_o  (before_hit_oldest)
  );

  fy_sched_older #(
      .DEPTH(DEPTH)
  ) u_miss_oldest (
      .older_i(older_i),
      .set_i  (miss_top),
      .any_o  (before_miss_oldest)
  );

  fy_sched_older #(
      .DEPTH(DEPTH)
  ) u_read_oldest (
      .older_i(older_i),
      .set_i  (read_waiting),
      .any_o  (before_read_oldest)
  );

  fy_sched_older #(
      .DEPTH(DEPTH)
  ) u_owner_oldest (
      .older_i(older_i),
      .set_i  (owns_row),
      .any_o  (before_owner_oldest)
  );

  assign hit_first    = hit_class & ~before_hit_first;
  assign hit_rest     = hit_class & ~hit_first;
  assign hit_second   = hit_rest & ~before_hit_second;
  assign miss_first   = miss_class & ~before_miss_first;
  assign hit_oldest   = hit_top & ~before_hit_oldest;
  assign miss_oldest  = miss_top & ~before_miss_oldest;
  assign read_oldest  = read_waiting & ~before_read_oldest;
  assign owner_oldest = owns_row & ~before_owner_oldest;

  // PER-BANK SUMMARY
  // Every flag is an OR over one bank's entries of a single bit per entry.
  // The channel's oldest hit and oldest miss are single entries, so their
  // banks are encoded and decoded instead.
  logic        [   PORT_W-1:0][DEPTH-1:0] port_bit;
  logic        [   BANK_W-1:0]            oldest_hit_bank;
  logic        [   BANK_W-1:0]            oldest_miss_bank;
  sched_cand_t [NUM_BANKS-1:0]            cand_d;

  always_comb begin
    oldest_hit_bank  = '0;
    oldest_miss_bank = '0;
    for (int i = 0; i < DEPTH; i++) begin
      for (int k = 0; k < PORT_W; k++) begin
        port_bit[k][i] = entry_i[i].port[k];
      end
      if (hit_oldest[i]) begin
        oldest_hit_bank = oldest_hit_bank | entry_bank[i];
      end
      if (miss_oldest[i]) begin
        oldest_miss_bank = oldest_miss_bank | entry_bank[i];
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      cand_d[b]              = '0;
      cand_d[b].first_valid  = |(hit_first & in_bank[b]);
      cand_d[b].first_urgent = bank_hit_urgent[b];
      for (int k = 0; k < PORT_W; k++) begin
        cand_d[b].first_port[k] = |(hit_first & port_bit[k] & in_bank[b]);
      end
      cand_d[b].miss_valid    = |(miss_any & in_bank[b]);
      cand_d[b].miss_urgent   = bank_miss_urgent[b];
      cand_d[b].miss_forcing  = bank_miss_forcing[b];
      // A deadline miss of the other direction still holds off a refresh
      // that is not urgent.
      cand_d[b].urgent_any    = |(miss_any & urgent & in_bank[b]);
      cand_d[b].miss_write    = |(miss_first & write & in_bank[b]);
      cand_d[b].older_miss    = |(hit_first & older_miss & in_bank[b]);
      // The owner of the open row counts as a hit in either direction, so no
      // queue or refresh PRE closes the row before its column command.
      cand_d[b].any_hit       = |((hit | owns_row) & in_bank[b]);
      cand_d[b].any_hit_other = |(hit_other & in_bank[b]);
      cand_d[b].any_entry     = |(valid & in_bank[b]);
      cand_d[b].oldest_hit    = (hit_oldest != '0) && (oldest_hit_bank == BANK_W'(b));
      cand_d[b].oldest_miss   = (miss_oldest != '0) && (oldest_miss_bank == BANK_W'(b));
    end
  end

  // DIRECTION SUMMARY
  sched_dir_sum_t dir_sum_d;

  // Reads urgent at a drain's turn are marked, and the mark clears as each
  // one issues. While the real-time note of the turn holds, reads that
  // become urgent are marked as well.
  logic [DEPTH-1:0] turn_reads_q;
  logic [DEPTH-1:0] turn_join;

  assign turn_join = join_i ? read_ready & urgent_entry : '0;

  always_comb begin
    dir_sum_d                     = '0;
    dir_sum_d.read_eligible       = |read_ready;
    dir_sum_d.write_eligible      = |write_ready;
    dir_sum_d.urgent_read         = |(read_ready & urgent_entry);
    dir_sum_d.urgent_write        = |(write_ready & urgent_entry);
    dir_sum_d.turn_reads_left     = |(turn_reads_q & read_waiting);
    dir_sum_d.read_blocked        = |(read_waiting & ~read_ready);
    dir_sum_d.oldest_read_blocked = |(read_oldest & ~read_ready);
    dir_sum_d.owner_read          = |(owner_oldest & ~write);
    dir_sum_d.owner_write         = |(owner_oldest & write);
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_o          <= '0;
      first_o         <= '0;
      second_o        <= '0;
      second_urgent_o <= '0;
      second_port_o   <= '0;
      miss_o          <= '0;
      hit_write_o     <= 1'b0;
      dir_sum_o       <= '0;
      turn_reads_q    <= '0;
      write_bank_q    <= '0;
    end else begin
      cand_o          <= cand_d;
      first_o         <= hit_first;
      second_o        <= hit_second;
      second_urgent_o <= hit_second & urgent;
      for (int k = 0; k < PORT_W; k++) begin
        second_port_o[k] <= hit_second & port_bit[k];
      end
      miss_o      <= miss_first;
      hit_write_o <= dir_write_i;
      dir_sum_o   <= dir_sum_d;
      if (turn_i) begin
        turn_reads_q <= read_ready & urgent_entry;
      end else begin
        turn_reads_q <= (turn_reads_q | turn_join) & read_waiting;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        write_bank_q[b] <= |(pending & write & in_bank[b]);
      end
    end
  end

  // ASSERTIONS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_assert_bank
    `FY_ASSERT(a_first_unique, $onehot0(hit_first & in_bank[b]), clk_i, rst_ni)
    `FY_ASSERT(a_second_unique, $onehot0(hit_second & in_bank[b]), clk_i, rst_ni)
    `FY_ASSERT(a_miss_unique, $onehot0(miss_first & in_bank[b]), clk_i, rst_ni)
    `FY_ASSERT(a_second_needs_first, |(hit_second & in_bank[b]) |-> |(hit_first & in_bank[b]),
               clk_i, rst_ni)
    `FY_ASSERT(a_first_urgent_valid, cand_o[b].first_urgent |-> cand_o[b].first_valid, clk_i,
               rst_ni)
    `FY_ASSERT(a_miss_urgent_valid, cand_o[b].miss_urgent |-> cand_o[b].miss_valid, clk_i, rst_ni)
    `FY_ASSERT(a_miss_forcing_urgent, cand_o[b].miss_forcing |-> cand_o[b].miss_urgent, clk_i,
               rst_ni)
    `FY_ASSERT(a_miss_valid_first, cand_d[b].miss_valid == |(miss_first & in_bank[b]), clk_i,
               rst_ni)
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_assert_entry
    `FY_ASSERT(a_age_irreflexive, entry_i[i].valid |-> !older_i[i][i], clk_i, rst_ni)
    `FY_ASSERT(a_bank_onehot,
               entry_i[i].valid |-> (entry_i[i].bank_oh == NUM_BANKS'(1) << entry_bank[i]), clk_i,
               rst_ni)
  end

  `FY_ASSERT(a_first_second_apart, (first_o & second_o) == '0, clk_i, rst_ni)
  `FY_ASSERT(a_one_oldest_hit, $onehot0(hit_oldest), clk_i, rst_ni)
  `FY_ASSERT(a_one_oldest_miss, $onehot0(miss_oldest), clk_i, rst_ni)
  `FY_ASSERT(a_one_oldest_owner, $onehot0(owner_oldest), clk_i, rst_ni)
  `FY_ASSERT(a_turn_reads_are_reads, (turn_reads_q & valid & write) == '0, clk_i, rst_ni)
  `FY_ASSERT(a_held_only_in_drain, !drain_i |-> (drain_held == '0), clk_i, rst_ni)
  `FY_COVER(c_drain_held_read, (drain_held & urgent_entry & pending) != '0, clk_i, rst_ni)
  `FY_COVER(c_turn_read_joined, (turn_join & ~turn_reads_q) != '0, clk_i, rst_ni)

endmodule
