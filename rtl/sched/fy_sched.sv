// Bank state, timing counters and two-stage FR-FCFS command pick for one channel.
module fy_sched
  import fy_pkg::*;
  import fy_sched_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  timing_t                                   timing_i,
    // Only the watermarks, the drain limits and the idle-close time are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_cfg_t                                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  port_cfg_t    [  MAX_PORTS-1:0]            port_cfg_i,
    // QUEUE
    input  queue_entry_t [      DEPTH-1:0]            entry_i,
    input  logic         [      DEPTH-1:0][DEPTH-1:0] older_i,
    input  logic         [  QUEUE_IDX_W:0]            write_count_i,
    input  logic                                      rt_wait_i,       // real-time port asks
    output logic                                      col_valid_o,
    output logic         [QUEUE_IDX_W-1:0]            col_idx_o,
    output logic                                      wdb_rd_en_o,
    output logic         [QUEUE_IDX_W-1:0]            wdb_rd_idx_o,
    input  logic         [ AXI_DATA_W-1:0]            wdb_rd_data_i,
    input  logic         [ AXI_STRB_W-1:0]            wdb_rd_strb_i,
    // READ TAGS
    output logic                                      tag_valid_o,
    output logic         [QUEUE_IDX_W-1:0]            tag_idx_o,
    // REFRESH
    input  logic                                      ref_pending_i,
    input  logic                                      ref_urgent_i,
    input  logic                                      ref_pullin_i,
    input  logic         [     BANK_W-1:0]            ref_bank_i,
    input  logic                                      ref_all_i,
    input  logic                                      ref_hold_i,
    output logic                                      ref_done_o,
    output logic                                      refab_done_o,
    // SEQUENCER
    input  logic                                      hold_i,
    input  logic                                      inj_valid_i,
    // Sequencer commands carry no bank or row.
    /* verilator lint_off UNUSEDSIGNAL */
    input  phy_cmd_t                                  inj_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                      inj_ready_o,
    output logic                                      banks_idle_o,
    // PHY
    output phy_cmd_t     [            1:0]            phy_cmd_o,
    output logic                                      phy_wr_valid_o,
    output logic         [ AXI_DATA_W-1:0]            phy_wr_data_o,
    output logic         [ AXI_STRB_W-1:0]            phy_wr_strb_o,
    // OPEN ROWS
    output row_cmd_t                                  row_cmd_o,
    output logic         [  NUM_BANKS-1:0]            bank_open_o,
    output logic         [  NUM_BANKS-1:0][ROW_W-1:0] bank_row_o
);
  `include "fy_assert.svh"

  // STAGE ONE
  sched_bank_t    [NUM_BANKS-1:0]            bank_state;
  sched_cand_t    [NUM_BANKS-1:0]            cand;
  logic           [    DEPTH-1:0]            first;
  logic           [    DEPTH-1:0]            second;
  logic           [    DEPTH-1:0]            second_urgent;
  logic           [   PORT_W-1:0][DEPTH-1:0] second_port;
  logic           [    DEPTH-1:0]            miss;
  logic                                      hit_write;
  sched_dir_sum_t                            dir_sum;
  logic                                      dir_write;
  logic                                      dir_drain;
  logic                                      dir_turn;
  logic                                      dir_join;
  logic           [    DEPTH-1:0]            owner_q;
  logic           [NUM_BANKS-1:0]            owned_q;

  fy_sched_stage1 #(
      .DEPTH(DEPTH)
  ) u_stage1 (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_i        (entry_i),
      .older_i        (older_i),
      .owner_i        (owner_q),
      .dir_write_i    (dir_write),
      .drain_i        (dir_drain),
      .turn_i         (dir_turn),
      .join_i         (dir_join),
      .cand_o         (cand),
      .first_o        (first),
      .second_o       (second),
      .second_urgent_o(second_urgent),
      .second_port_o  (second_port),
      .miss_o         (miss),
      .hit_write_o    (hit_write),
      .dir_sum_o      (dir_sum)
  );

  // DIRECTION
  logic [QUEUE_IDX_W-1:0] drain_min_q;
  logic [            7:0] drain_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_min_q    <= '0;
      drain_cycles_q <= '0;
    end else begin
      drain_min_q    <= cfg_i.drain_min;
      drain_cycles_q <= cfg_i.drain_cycles;
    end
  end

  fy_sched_dir u_dir (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_high_i     (cfg_i.wr_high),
      .wr_low_i      (cfg_i.wr_low),
      .drain_min_i   (drain_min_q),
      .drain_cycles_i(drain_cycles_q),
      .wait_bound_i  (cfg_i.queue_wait_bound),
      .write_count_i (write_count_i),
      .sum_i         (dir_sum),
      .wr_issued_i   (wdb_rd_en_o),
      .rt_wait_i     (rt_wait_i),
      .write_o       (dir_write),
      .drain_o       (dir_drain),
      .turn_o        (dir_turn),
      .join_o        (dir_join)
  );

  // REFRESH REQUESTS
  // The requests of fy_refresh are registered on entry, so the refresh lock
  // and the refresh pick start from a flop and not from the unit's input
  // budget. The pick thus sees each request one cycle late. In the cycle after
  // a REFpb or REFab the registers still hold the request that was just
  // served, and the pick's refresh mask covers exactly that cycle.
  logic              ref_pending_q;
  logic              ref_urgent_q;
  logic              ref_pullin_q;
  logic [BANK_W-1:0] ref_bank_q;
  logic              ref_all_q;
  logic              ref_hold_q;
  logic              ref_allow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_pending_q <= 1'b0;
      ref_urgent_q  <= 1'b0;
      ref_pullin_q  <= 1'b0;
      ref_bank_q    <= '0;
      ref_all_q     <= 1'b0;
      ref_hold_q    <= 1'b0;
    end else begin
      ref_pending_q <= ref_pending_i;
      ref_urgent_q  <= ref_urgent_i;
      ref_pullin_q  <= ref_pullin_i;
      ref_bank_q    <= ref_bank_i;
      ref_all_q     <= ref_all_i;
      ref_hold_q    <= ref_hold_i;
    end
  end

  // In the refresh hold fy_refresh asks only at the postpone limit, but a
  // request registered in the cycle before the hold was raised under the
  // rules outside it. No refresh is served in that first cycle of the hold.
  // In every later cycle of the hold the registered request was made under
  // the hold, and a request at the limit one cycle ago is still at the limit
  // unless it was served, which the refresh mask covers.
  assign ref_allow = !ref_hold_i || ref_hold_q;

  // STAGE TWO
  sched_ready_t                       ready;
  sched_power_e                       power;
  sched_col_issue_t                   col;
  logic             [      DEPTH-1:0] col_entry;
  logic             [QUEUE_IDX_W-1:0] col_idx;
  logic             [      COL_W-1:0] col_col;
  sched_row_issue_t                   row;
  logic             [  NUM_BANKS-1:0] row_bank_oh;

  fy_sched_pick #(
      .DEPTH(DEPTH)
  ) u_pick (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .port_cfg_i     (port_cfg_i),
      .cand_i         (cand),
      .first_i        (first),
      .second_i       (second),
      .second_urgent_i(second_urgent),
      .second_port_i  (second_port),
      .miss_i         (miss),
      .hit_write_i    (hit_write),
      .entry_i        (entry_i),
      .owned_i        (owned_q),
      .bank_i         (bank_state),
      .ready_i        (ready),
      .power_i        (power),
      .dir_write_i    (dir_write),
      .hold_i         (hold_i),
      .ref_pending_i  (ref_pending_q),
      .ref_urgent_i   (ref_urgent_q),
      .ref_pullin_i   (ref_pullin_q),
      .ref_bank_i     (ref_bank_q),
      .ref_all_i      (ref_all_q),
      .ref_allow_i    (ref_allow),
      .ref_done_o     (ref_done_o),
      .refab_done_o   (refab_done_o),
      .inj_valid_i    (inj_valid_i),
      .inj_cmd_i      (inj_cmd_i.cmd),
      .inj_ready_o    (inj_ready_o),
      .banks_idle_o   (banks_idle_o),
      .col_o          (col),
      .col_entry_o    (col_entry),
      .col_idx_o      (col_idx),
      .col_col_o      (col_col),
      .row_o          (row),
      .row_bank_oh_o  (row_bank_oh)
  );

  // BANKS
  // The idle-close time is registered, because the bank's idle compare feeds
  // the row pick and the bank timers within the same cycle.
  logic [IDLE_W-1:0] idle_close_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_close_q <= '0;
    end else begin
      idle_close_q <= cfg_i.idle_close;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic on_row;
    logic on_col;

    assign on_row = row.valid && (row.bank == BANK_W'(b));
    assign on_col = col.valid && (col.bank == BANK_W'(b));

    fy_sched_bank u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .timing_i     (timing_i),
        .idle_close_i (idle_close_q),
        .act_i        (on_row && (row.cmd == CMD_ACT)),
        .act_row_i    (row.row),
        .pre_i        (on_row && (row.cmd == CMD_PRE)),
        .reserve_i    (row.reserve),
        .reserve_row_i(row.row),
        .reserve_idx_i(row.idx),
        .rd_i         (on_col && !col.write),
        .wr_i         (on_col && col.write),
        .refpb_i      (on_row && (row.cmd == CMD_REFPB)),
        .preab_i      (row.valid && (row.cmd == CMD_PREAB)),
        .state_o      (bank_state[b])
    );
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open_o[b] = bank_state[b].open;
      bank_row_o[b]  = bank_state[b].row;
    end
  end

  // OWNED ROWS
  // A row opened for a forcing entry is held until that entry's column
  // command goes. Only a close forced from outside the queue ends it earlier,
  // and the entry then misses again. The owner is recorded one cycle after its
  // ACT, which no pick can see because the bank is busy in that cycle. Each
  // bank keeps its own flag as well, so the pick never ORs the owner vector.
  logic                   own_pending_q;
  logic [QUEUE_IDX_W-1:0] own_idx_q;
  logic [  NUM_BANKS-1:0] own_bank_q;
  logic [  NUM_BANKS-1:0] closing;
  logic                   col_owner;
  logic [      DEPTH-1:0] owner_d;
  logic [  NUM_BANKS-1:0] owned_d;

  assign closing   = (row.valid && (row.cmd inside {CMD_PRE, CMD_PREAB})) ? row_bank_oh : '0;
  assign col_owner = |(col_entry & owner_q);

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      owner_d[i] = (owner_q[i] || (own_pending_q && (own_idx_q == QUEUE_IDX_W'(i)))) &&
          !col_entry[i] && !(|(entry_i[i].bank_oh & closing));
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      owned_d[bank] = (owned_q[bank] || (own_pending_q && own_bank_q[bank])) && !closing[bank] &&
          !(col.valid && (col.bank == BANK_W'(bank)) && col_owner);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q       <= '0;
      owned_q       <= '0;
      own_pending_q <= 1'b0;
      own_idx_q     <= '0;
      own_bank_q    <= '0;
    end else begin
      owner_q       <= owner_d;
      owned_q       <= owned_d;
      own_pending_q <= row.valid && (row.cmd == CMD_ACT) && row.own;
      own_idx_q     <= row.idx;
      own_bank_q    <= row_bank_oh;
    end
  end

  // CHANNEL TIMERS
  fy_sched_timing u_timing (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .timing_i(timing_i),
      .row_i   (row),
      .col_i   (col),
      .ready_o (ready),
      .power_o (power)
  );

  // QUEUE SIDE
  assign col_valid_o  = col.valid;
  assign col_idx_o    = col_idx;
  assign wdb_rd_en_o  = col.valid && col.write;
  assign wdb_rd_idx_o = col_idx;
  assign tag_valid_o  = col.valid && !col.write;
  assign tag_idx_o    = col_idx;

  // PHY COMMAND REGISTERS
  phy_cmd_t row_cmd_d;
  phy_cmd_t col_cmd_d;
  phy_cmd_t [1:0] phy_cmd_q;

  always_comb begin
    row_cmd_d = '0;
    if (row.valid) begin
      row_cmd_d.cmd  = row.cmd;
      row_cmd_d.bg   = row.bank[BANK_W-1-:BG_W];
      row_cmd_d.bank = row.bank[BA_W-1:0];
      row_cmd_d.row  = row.row;
      if (row.cmd == CMD_MRW) begin
        row_cmd_d.mr_addr = inj_cmd_i.mr_addr;
        row_cmd_d.mr_data = inj_cmd_i.mr_data;
      end
    end

    col_cmd_d = '0;
    if (col.valid) begin
      col_cmd_d.cmd  = col.write ? CMD_WR : CMD_RD;
      col_cmd_d.bg   = col.bank[BANK_W-1-:BG_W];
      col_cmd_d.bank = col.bank[BA_W-1:0];
      col_cmd_d.col  = col_col;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_cmd_q <= '0;
    end else begin
      phy_cmd_q[0] <= row_cmd_d;
      phy_cmd_q[1] <= col_cmd_d;
    end
  end

  assign phy_cmd_o = phy_cmd_q;

  // ROW COMMAND BROADCAST
  row_cmd_t row_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_cmd_q <= '0;
    end else begin
      row_cmd_q.valid   <= row.valid;
      row_cmd_q.cmd     <= row.valid ? row.cmd : CMD_NOP;
      row_cmd_q.bank_oh <= row.valid ? row_bank_oh : '0;
      row_cmd_q.row     <= (row.valid && (row.cmd == CMD_ACT)) ? row.row : '0;
    end
  end

  assign row_cmd_o = row_cmd_q;

  // WRITE DATA PIPE
  // WDB data arrives the cycle after the pick, together with the WR on the
  // PHY, and is registered once more to sit one cycle behind its command.
  logic                  wr_data_due_q;
  logic                  phy_wr_valid_q;
  logic [AXI_DATA_W-1:0] phy_wr_data_q;
  logic [AXI_STRB_W-1:0] phy_wr_strb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_data_due_q  <= 1'b0;
      phy_wr_valid_q <= 1'b0;
      phy_wr_data_q  <= '0;
      phy_wr_strb_q  <= '0;
    end else begin
      wr_data_due_q  <= wdb_rd_en_o;
      phy_wr_valid_q <= wr_data_due_q;
      if (wr_data_due_q) begin
        phy_wr_data_q <= wdb_rd_data_i;
        phy_wr_strb_q <= wdb_rd_strb_i;
      end
    end
  end

  assign phy_wr_valid_o = phy_wr_valid_q;
  assign phy_wr_data_o  = phy_wr_data_q;
  assign phy_wr_strb_o  = phy_wr_strb_q;

  // ASSERTIONS
  `FY_ASSERT(a_row_slot_no_column, !(phy_cmd_o[0].cmd inside {CMD_RD, CMD_WR}), clk_i, rst_ni)
  `FY_ASSERT(a_column_slot_only_column, phy_cmd_o[1].cmd inside {CMD_NOP, CMD_RD, CMD_WR}, clk_i,
             rst_ni)
  `FY_ASSERT(a_wdata_after_wr, (phy_cmd_o[1].cmd == CMD_WR) |=> phy_wr_valid_o, clk_i, rst_ni)
  `FY_ASSERT(a_wdata_only_after_wr, phy_wr_valid_o |-> $past(phy_cmd_o[1].cmd == CMD_WR), clk_i,
             rst_ni)
`ifndef SYNTHESIS
  // Port, slot, urgency and retry state play no part in the pick checks.
  /* verilator lint_off UNUSEDSIGNAL */
  queue_entry_t picked;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         picked_matches;
  logic         picked_row_open;

  assign picked = entry_i[col_idx_o];
  assign picked_matches = picked.valid && (picked.write == col.write) && (bank_index(
      picked.bg, picked.bank
  ) == col.bank) && (picked.col == col_col) && !picked.issued && picked.eligible;
  assign picked_row_open = bank_state[col.bank].open && (bank_state[col.bank].row == picked.row);

  `FY_ASSERT(a_col_entry_matches, col_valid_o |-> picked_matches, clk_i, rst_ni)
  `FY_ASSERT(a_col_row_open, col_valid_o |-> picked_row_open, clk_i, rst_ni)

  logic owner_valid_ok;

  always_comb begin
    owner_valid_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (owner_q[i] && !entry_i[i].valid) begin
        owner_valid_ok = 1'b0;
      end
    end
  end

  `FY_ASSERT(a_owner_valid, owner_valid_ok, clk_i, rst_ni)

  logic [NUM_BANKS-1:0] owner_banks;

  always_comb begin
    owner_banks = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (owner_q[i]) begin
        owner_banks = owner_banks | entry_i[i].bank_oh;
      end
    end
  end

  `FY_ASSERT(a_owned_matches_owner, owned_q == owner_banks, clk_i, rst_ni)
`endif
  `FY_ASSERT(a_col_entry_picked, col_valid_o |-> (col_entry == (DEPTH'(1) << col_idx_o)), clk_i,
             rst_ni)
  `FY_ASSERT(a_ref_request_fresh, (ref_done_o || refab_done_o) |=> !ref_done_o, clk_i, rst_ni)
  `FY_ASSERT(a_ref_hold_start,
             ref_hold_i && !ref_hold_q |-> !ref_done_o && (!refab_done_o || inj_ready_o), clk_i,
             rst_ni)
  `FY_ASSERT(a_own_only_act, row.own |-> row.valid && (row.cmd == CMD_ACT), clk_i, rst_ni)
  `FY_ASSERT(a_row_cmd_bank,
             row_cmd_o.valid && (row_cmd_o.cmd inside {CMD_ACT, CMD_PRE, CMD_REFPB}) |-> $onehot
             (row_cmd_o.bank_oh), clk_i, rst_ni)
  `FY_ASSERT(a_all_bank_alone,
             row.valid && !(row.cmd inside {CMD_ACT, CMD_PRE, CMD_REFPB}) |-> !col.valid, clk_i,
             rst_ni)
  `FY_ASSERT_KNOWN(a_phy_cmd_known, phy_cmd_o[0].cmd, clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_col_valid_known, col_valid_o, clk_i, rst_ni)

endmodule
