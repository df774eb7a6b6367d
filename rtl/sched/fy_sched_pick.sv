// Stage two of the pick: one column and one row-slot command among the sixteen banks.
module fy_sched_pick
  import fy_pkg::*;
  import fy_sched_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  port_cfg_t        [  MAX_PORTS-1:0]            port_cfg_i,
    // STAGE ONE
    input  sched_cand_t      [  NUM_BANKS-1:0]            cand_i,
    input  logic             [      DEPTH-1:0]            first_i,
    input  logic             [      DEPTH-1:0]            second_i,
    input  logic             [      DEPTH-1:0]            second_urgent_i,
    input  logic             [     PORT_W-1:0][DEPTH-1:0] second_port_i,
    input  logic             [      DEPTH-1:0]            miss_i,
    input  logic                                          hit_write_i,
    // Only the bank, row and column of an entry are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  queue_entry_t     [      DEPTH-1:0]            entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [  NUM_BANKS-1:0]            owned_i,
    input  sched_bank_t      [  NUM_BANKS-1:0]            bank_i,
    input  sched_ready_t                                  ready_i,
    input  sched_power_e                                  power_i,
    input  logic                                          dir_write_i,
    input  logic                                          hold_i,
    // REFRESH
    input  logic                                          ref_pending_i,
    input  logic                                          ref_urgent_i,
    input  logic                                          ref_pullin_i,
    input  logic             [     BANK_W-1:0]            ref_bank_i,
    input  logic                                          ref_all_i,
    input  logic                                          ref_allow_i,
    output logic                                          ref_done_o,
    output logic                                          refab_done_o,
    // SEQUENCER
    input  logic                                          inj_valid_i,
    input  phy_cmd_e                                      inj_cmd_i,
    output logic                                          inj_ready_o,
    output logic                                          banks_idle_o,
    // ISSUE
    output sched_col_issue_t                              col_o,
    output logic             [      DEPTH-1:0]            col_entry_o,
    output logic             [QUEUE_IDX_W-1:0]            col_idx_o,
    output logic             [      COL_W-1:0]            col_col_o,
    output sched_row_issue_t                              row_o,
    output logic             [  NUM_BANKS-1:0]            row_bank_oh_o
);

  `include "fy_assert.svh"

  // Lowest set bit, through a prefix OR rather than a carry chain.
  function automatic logic [NUM_BANKS-1:0] first_set(input logic [NUM_BANKS-1:0] request);
    logic [NUM_BANKS-1:0] prefix;
    prefix = request;
    for (int shift = 1; shift < NUM_BANKS; shift = shift << 1) begin
      prefix = prefix | (prefix << shift);
    end
    return request & ~(prefix << 1);
  endfunction

  // Round robin: first request at or above the pointer, else the first one.
  function automatic logic [NUM_BANKS-1:0] rr_pick(input logic [NUM_BANKS-1:0] request,
                                                   input logic [NUM_BANKS-1:0] from);
    logic [NUM_BANKS-1:0] upper;
    upper = request & from;
    return (upper != '0) ? first_set(upper) : first_set(request);
  endfunction

  // Banks strictly above the picked one.
  function automatic logic [NUM_BANKS-1:0] above(input logic [NUM_BANKS-1:0] onehot);
    logic [NUM_BANKS-1:0] prefix;
    prefix = onehot;
    for (int shift = 1; shift < NUM_BANKS; shift = shift << 1) begin
      prefix = prefix | (prefix << shift);
    end
    return ~prefix;
  endfunction

  function automatic logic [BANK_W-1:0] bank_pointer(input logic [NUM_BANKS-1:0] onehot);
    logic [BANK_W-1:0] index;
    index = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (onehot[b]) begin
        index = index | BANK_W'(b);
      end
    end
    return index;
  endfunction

  // ENTRY COLUMNS
  logic [NUM_BANKS-1:0][DEPTH-1:0] in_bank;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        in_bank[b][i] = entry_i[i].bank_oh[b];
      end
    end
  end

  // STATE FROM THE LAST CYCLE
  logic [    DEPTH-1:0] last_col_entry_q;
  logic [    DEPTH-1:0] last_col_peers_q;  // entries of the last column command's bank
  logic [NUM_BANKS-1:0] last_col_bank_q;
  logic [NUM_BANKS-1:0] row_busy_q;
  logic [NUM_BANKS-1:0] col_from_q;
  logic [NUM_BANKS-1:0] row_from_q;
  logic                 ref_mask_q;
  logic                 banks_idle_q;

  // GATES
  logic                 active;
  logic                 common_go;
  logic                 queue_col_go;
  logic                 queue_row_go;
  logic                 ref_go;

  assign active       = (power_i == PWR_ACTIVE);
  assign common_go    = active && ready_i.any_ok && ready_i.mrd_ok && !inj_valid_i;
  assign queue_col_go = common_go && !hold_i && !ref_all_i;
  assign queue_row_go = common_go && !hold_i && !ref_all_i;
  assign ref_go       = common_go && !ref_mask_q && ref_allow_i;

  // BANK LOOKUPS
  // The cap compare runs for every port so the hit's port only selects a
  // bit. The caps are registered to keep the configuration inputs off the
  // path to the column outputs.
  logic [MAX_PORTS-1:0][ STREAK_W-1:0] hit_cap_q;
  logic [NUM_BANKS-1:0][MAX_PORTS-1:0] cap_reached;
  logic [NUM_BANKS-1:0]                open_banks;
  logic [NUM_BANKS-1:0]                reserved_banks;
  logic [NUM_BANKS-1:0]                miss_forcing_banks;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      open_banks[b] = bank_i[b].open;
      reserved_banks[b] = bank_i[b].reserved;
      miss_forcing_banks[b] = cand_i[b].miss_forcing;
      for (int p = 0; p < MAX_PORTS; p++) begin
        cap_reached[b][p] = (bank_i[b].streak >= hit_cap_q[p]);
      end
    end
  end

  // SECOND HIT
  // Only the bank of the last column command can have its first hit taken
  // already, so the second hit is looked up for that bank alone.
  logic              first_stale;
  logic              second_valid;
  logic              second_urgent;
  logic [PORT_W-1:0] second_port;

  always_comb begin
    logic [DEPTH-1:0] second_peer;
    second_peer   = second_i & last_col_peers_q;
    first_stale   = |(first_i & last_col_entry_q);
    second_valid  = |second_peer;
    second_urgent = |(second_urgent_i & last_col_peers_q);
    for (int k = 0; k < PORT_W; k++) begin
      second_port[k] = |(second_port_i[k] & last_col_peers_q);
    end
  end

  // COLUMN CANDIDATES
  // The entry picked last cycle is still in the stage-one registers, so its
  // bank falls back to its second hit and keeps a column command every cycle.
  logic [NUM_BANKS-1:0] first_used;
  logic [NUM_BANKS-1:0] hit_valid;
  logic [NUM_BANKS-1:0] hit_urgent;
  logic [NUM_BANKS-1:0] cap_block;
  logic [NUM_BANKS-1:0] urgent_force;
  logic [NUM_BANKS-1:0] ref_lock;
  logic [NUM_BANKS-1:0] col_ok;

  always_comb begin
    logic first_ok;
    logic second_ok;
    logic cap_hit;
    logic [BG_W-1:0] bg;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bg = BG_W'(b >> BA_W);
      first_ok = cand_i[b].first_valid && !(first_stale && last_col_bank_q[b]);
      second_ok = second_valid && first_stale && last_col_bank_q[b];
      first_used[b] = first_ok;
      hit_valid[b] = first_ok || second_ok;
      hit_urgent[b] = first_ok ? cand_i[b].first_urgent : (second_ok && second_urgent);
      cap_hit = first_ok ? cap_reached[b][cand_i[b].first_port] : cap_reached[b][second_port];

      cap_block[b] = hit_valid[b] && !hit_urgent[b] && cand_i[b].older_miss && cap_hit &&
          !owned_i[b];
      urgent_force[b] = cand_i[b].miss_forcing && !hit_urgent[b] && !owned_i[b];
      ref_lock[b] = ref_pending_i && ref_urgent_i && !ref_mask_q && (ref_bank_i == BANK_W'(b));

      col_ok[b] = hit_valid[b] && (hit_write_i == dir_write_i) && bank_i[b].open &&
          !row_busy_q[b] && bank_i[b].col_ready && ready_i.ccd_ok[bg] &&
          (hit_write_i ? ready_i.wr_ok : ready_i.rd_ok) && !cap_block[b] &&
          !urgent_force[b] && !ref_lock[b];
    end
  end

  // COLUMN PICK
  // The channel-wide gate applies after the pick, which it cannot change, to
  // keep the sequencer and refresh inputs off the path to the column outputs.
  logic [NUM_BANKS-1:0] col_urgent;
  logic [NUM_BANKS-1:0] col_oldest;
  logic [NUM_BANKS-1:0] col_pick;
  logic [NUM_BANKS-1:0] col_onehot;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      col_urgent[b] = col_ok[b] && hit_urgent[b];
      col_oldest[b] = col_ok[b] && first_used[b] && cand_i[b].oldest_hit;
    end
    if (col_urgent != '0) begin
      col_pick = rr_pick(col_urgent, col_from_q);
    end else if (col_oldest != '0) begin
      col_pick = first_set(col_oldest);
    end else begin
      col_pick = rr_pick(col_ok, col_from_q);
    end
    col_onehot = queue_col_go ? col_pick : '0;
  end

  // COLUMN FIELDS
  // The picked bank names one winner, and its fields are read through a
  // single one-hot select over the queue.
  logic [      DEPTH-1:0] col_peers;
  logic [      DEPTH-1:0] col_entry;
  logic [QUEUE_IDX_W-1:0] col_idx;
  logic [      COL_W-1:0] col_col;

  always_comb begin
    logic col_first;
    col_first = |(col_pick & first_used);
    col_idx   = '0;
    col_col   = '0;
    for (int i = 0; i < DEPTH; i++) begin
      col_peers[i] = |(entry_i[i].bank_oh & col_pick);
      col_entry[i] = col_peers[i] && (col_first ? first_i[i] : second_i[i]);
      if (col_entry[i]) begin
        col_idx = col_idx | QUEUE_IDX_W'(i);
        col_col = col_col | entry_i[i].col;
      end
    end

    col_o       = '0;
    col_o.valid = queue_col_go && (col_pick != '0);
    col_o.write = hit_write_i;
    col_o.bank  = queue_col_go ? bank_pointer(col_pick) : '0;
    col_entry_o = queue_col_go ? col_entry : '0;
    col_idx_o   = queue_col_go ? col_idx : '0;
    col_col_o   = queue_col_go ? col_col : '0;
  end

  // ROW CANDIDATES
  logic [NUM_BANKS-1:0] bank_free;
  logic [NUM_BANKS-1:0] act_can;
  logic [NUM_BANKS-1:0] pre_can;
  logic [NUM_BANKS-1:0] miss_cmd;
  logic [NUM_BANKS-1:0] row_urgent;
  logic [NUM_BANKS-1:0] row_normal;
  logic [NUM_BANKS-1:0] row_oldest;
  logic [NUM_BANKS-1:0] row_idle;
  logic [NUM_BANKS-1:0] row_prepare;
  logic                 any_open;
  logic                 all_pre_ready;
  logic                 all_act_ready;

  always_comb begin
    logic is_ref;
    logic miss_pre;
    logic act_ref_block;
    logic miss_current;
    logic prepare_pre;
    any_open      = 1'b0;
    all_pre_ready = 1'b1;
    all_act_ready = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      is_ref = ref_pending_i && !ref_mask_q && (ref_bank_i == BANK_W'(b));
      bank_free[b] = !row_busy_q[b] && !col_onehot[b];
      act_can[b] = cand_i[b].miss_valid && !bank_i[b].open && bank_i[b].act_ready &&
          ready_i.act_ok && bank_free[b];
      pre_can[b] = bank_i[b].open && bank_i[b].pre_ready && bank_free[b];
      miss_current = cand_i[b].miss_urgent || (cand_i[b].miss_write == dir_write_i);
      miss_pre = cand_i[b].miss_valid && (!cand_i[b].any_hit || cap_block[b] || urgent_force[b]);
      prepare_pre = !cand_i[b].any_hit && !cand_i[b].any_hit_other;
      act_ref_block = is_ref && (ref_urgent_i || !cand_i[b].miss_urgent);
      miss_cmd[b] = (act_can[b] && !act_ref_block) || (pre_can[b] && miss_pre);
      row_normal[b] = queue_row_go && miss_cmd[b] && miss_current && !(is_ref && ref_urgent_i);
      // A bank with work only for the other direction opens its row early,
      // so the next phase starts with hits.
      row_prepare[b] = queue_row_go && !miss_current && !is_ref &&
          ((act_can[b] && !act_ref_block) || (pre_can[b] && miss_pre && prepare_pre));
      row_urgent[b] = row_normal[b] && cand_i[b].miss_urgent;
      row_oldest[b] = row_normal[b] && cand_i[b].oldest_miss;
      row_idle[b] = common_go && !ref_all_i && pre_can[b] && bank_i[b].idle && !cand_i[b].any_entry;
      any_open = any_open || bank_i[b].open;
      all_pre_ready = all_pre_ready && (!bank_i[b].open || bank_i[b].pre_ready);
      all_act_ready = all_act_ready && bank_i[b].act_ready;
    end
  end

  // REFRESH CANDIDATES
  logic ref_refpb_can;
  logic ref_pre_can;
  logic ref_entry_urgent;
  logic ref_urgent_go;
  logic ref_normal_refpb;
  logic ref_normal_pre;
  logic ref_pullin_go;
  logic preab_can;
  logic refab_can;

  always_comb begin
    ref_refpb_can = !bank_i[ref_bank_i].open && bank_i[ref_bank_i].act_ready &&
        ready_i.refpb_ok && bank_free[ref_bank_i] && ref_go;
    ref_pre_can = bank_i[ref_bank_i].open && bank_i[ref_bank_i].pre_ready &&
        bank_free[ref_bank_i] && ref_go;
    ref_entry_urgent = cand_i[ref_bank_i].urgent_any || cand_i[ref_bank_i].first_urgent;
    ref_urgent_go = ref_pending_i && ref_urgent_i && !ref_all_i && (ref_refpb_can || ref_pre_can);
    ref_normal_refpb = ref_pending_i && !ref_urgent_i && !ref_all_i && ref_refpb_can &&
        !ref_entry_urgent;
    ref_normal_pre = ref_pending_i && !ref_urgent_i && !ref_all_i && ref_pre_can &&
        !ref_entry_urgent && !cand_i[ref_bank_i].any_hit;
    ref_pullin_go = ref_pullin_i && !ref_pending_i && !ref_all_i && ref_refpb_can &&
        !cand_i[ref_bank_i].any_entry;
    preab_can = ref_all_i && ref_go && any_open && all_pre_ready;
    refab_can = ref_all_i && ref_go && !any_open && all_act_ready && ready_i.refpb_ok;
  end

  // SEQUENCER COMMAND
  logic inj_go;

  always_comb begin
    unique case (inj_cmd_i)
      CMD_PREAB: inj_go = active && ready_i.any_ok && ready_i.mrd_ok && all_pre_ready;
      CMD_REFAB, CMD_SRE:
      inj_go = active && ready_i.any_ok && ready_i.mrd_ok && !any_open && all_act_ready &&
          ready_i.refpb_ok;
      CMD_MRW: inj_go = active && ready_i.any_ok && ready_i.mrw_ok;
      CMD_PDE: inj_go = active && ready_i.any_ok && ready_i.mrd_ok;
      CMD_PDX:
      inj_go = (power_i == PWR_DOWN) && ready_i.exit_ok && ready_i.any_ok && ready_i.mrd_ok;
      CMD_SRX:
      inj_go = (power_i == PWR_SELF_REFRESH) && ready_i.exit_ok && ready_i.any_ok && ready_i.mrd_ok;
      default: inj_go = 1'b0;
    endcase
    inj_go = inj_go && inj_valid_i;
  end

  // ROW PICK
  sched_row_issue_t                 row_pick;
  logic             [NUM_BANKS-1:0] row_onehot;
  logic                             row_from_queue;
  logic             [NUM_BANKS-1:0] ref_bank_oh;

  always_comb begin
    ref_bank_oh = '0;
    ref_bank_oh[ref_bank_i] = 1'b1;
  end

  always_comb begin
    row_pick       = '0;
    row_bank_oh_o  = '0;
    row_onehot     = '0;
    row_from_queue = 1'b0;
    inj_ready_o    = 1'b0;
    ref_done_o     = 1'b0;
    refab_done_o   = 1'b0;
    if (inj_go) begin
      row_pick.valid = 1'b1;
      row_pick.cmd   = inj_cmd_i;
      row_bank_oh_o  = (inj_cmd_i inside {CMD_PREAB, CMD_REFAB}) ? '1 : '0;
      inj_ready_o    = 1'b1;
      refab_done_o   = (inj_cmd_i == CMD_REFAB);
    end else if (preab_can) begin
      row_pick.valid = 1'b1;
      row_pick.cmd   = CMD_PREAB;
      row_bank_oh_o  = '1;
    end else if (refab_can) begin
      row_pick.valid = 1'b1;
      row_pick.cmd   = CMD_REFAB;
      row_bank_oh_o  = '1;
      refab_done_o   = 1'b1;
    end else if (ref_urgent_go) begin
      row_pick.valid = 1'b1;
      row_pick.cmd   = ref_refpb_can ? CMD_REFPB : CMD_PRE;
      row_pick.bank  = ref_bank_i;
      row_bank_oh_o  = ref_bank_oh;
      ref_done_o     = ref_refpb_can;
    end else if (row_urgent != '0) begin
      row_onehot     = rr_pick(row_urgent, row_from_q);
      row_from_queue = 1'b1;
    end else if (ref_normal_refpb || ref_normal_pre) begin
      row_pick.valid = 1'b1;
      row_pick.cmd   = ref_normal_refpb ? CMD_REFPB : CMD_PRE;
      row_pick.bank  = ref_bank_i;
      row_bank_oh_o  = ref_bank_oh;
      ref_done_o     = ref_normal_refpb;
    end else if (row_oldest != '0) begin
      row_onehot     = first_set(row_oldest);
      row_from_queue = 1'b1;
    end else if (row_normal != '0) begin
      row_onehot     = rr_pick(row_normal, row_from_q);
      row_from_queue = 1'b1;
    end else if (ref_pullin_go) begin
      row_pick.valid = 1'b1;
      row_pick.cmd   = CMD_REFPB;
      row_pick.bank  = ref_bank_i;
      row_bank_oh_o  = ref_bank_oh;
      ref_done_o     = 1'b1;
    end else if (row_prepare != '0) begin
      row_onehot     = rr_pick(row_prepare, row_from_q);
      row_from_queue = 1'b1;
    end else if (row_idle != '0) begin
      row_onehot     = first_set(row_idle);
      row_pick.valid = 1'b1;
      row_pick.cmd   = CMD_PRE;
      row_pick.bank  = bank_pointer(row_onehot);
      row_bank_oh_o  = row_onehot;
    end

    if (row_from_queue) begin
      row_pick.valid = 1'b1;
      row_pick.bank  = bank_pointer(row_onehot);
      row_bank_oh_o  = row_onehot;
    end
  end

  // ROW FIELDS
  // The miss of the picked bank is read through one one-hot select over the
  // queue, after the pick. A reserved bank opens the row of its reservation.
  logic [      DEPTH-1:0] row_entry;
  logic [QUEUE_IDX_W-1:0] miss_idx;
  logic [      ROW_W-1:0] miss_row;
  logic                   row_open;
  logic                   row_reserved;
  logic                   row_miss_forcing;
  logic                   row_force;

  always_comb begin
    miss_idx = '0;
    miss_row = '0;
    for (int i = 0; i < DEPTH; i++) begin
      row_entry[i] = miss_i[i] && row_from_queue && |(entry_i[i].bank_oh & row_onehot);
      if (row_entry[i]) begin
        miss_idx = miss_idx | QUEUE_IDX_W'(i);
        miss_row = miss_row | entry_i[i].row;
      end
    end
    row_open         = |(row_onehot & open_banks);
    row_reserved     = |(row_onehot & reserved_banks);
    row_miss_forcing = |(row_onehot & miss_forcing_banks);
    row_force        = |(row_onehot & urgent_force);
  end

  always_comb begin
    row_o = row_pick;
    if (row_from_queue) begin
      if (row_open) begin
        row_o.cmd     = CMD_PRE;
        row_o.reserve = row_force;
        row_o.row     = miss_row;
        row_o.idx     = miss_idx;
      end else begin
        row_o.cmd = CMD_ACT;
        row_o.row = row_reserved ? bank_i[row_o.bank].reserved_row : miss_row;
        row_o.idx = row_reserved ? bank_i[row_o.bank].reserved_idx : miss_idx;
        row_o.own = row_reserved || row_miss_forcing;
      end
    end
  end

  // LAST-CYCLE STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_col_entry_q <= '0;
      last_col_peers_q <= '0;
      last_col_bank_q  <= '0;
      row_busy_q       <= '0;
      col_from_q       <= '0;
      row_from_q       <= '0;
      ref_mask_q       <= 1'b0;
      banks_idle_q     <= 1'b0;
    end else begin
      last_col_entry_q <= col_entry_o;
      last_col_peers_q <= queue_col_go ? col_peers : '0;
      last_col_bank_q <= col_onehot;
      ref_mask_q <= ref_done_o || refab_done_o;
      banks_idle_q     <= !any_open && all_act_ready && ready_i.refpb_ok && ready_i.any_ok &&
          !row_o.valid && !col_o.valid;

      row_busy_q <= '0;
      if (row_o.valid) begin
        if (row_o.cmd inside {CMD_ACT, CMD_PRE, CMD_REFPB, CMD_PREAB}) begin
          row_busy_q <= row_bank_oh_o;
        end
      end

      if (col_o.valid) begin
        col_from_q <= above(col_onehot);
      end
      if (row_from_queue) begin
        row_from_q <= above(row_onehot);
      end
    end
  end

  assign banks_idle_o = banks_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_cap_q <= '0;
    end else begin
      for (int port = 0; port < MAX_PORTS; port++) begin
        hit_cap_q[port] <= port_cfg_i[port].hit_cap;
      end
    end
  end

  // ASSERTIONS
  `FY_ASSERT(a_col_onehot, $onehot0(col_onehot), clk_i, rst_ni)
  `FY_ASSERT(a_row_onehot, $onehot0(row_onehot), clk_i, rst_ni)
  `FY_ASSERT(a_col_one_entry, col_o.valid |-> $onehot(col_entry_o), clk_i, rst_ni)
  `FY_ASSERT(a_col_entry_in_bank, (col_entry_o & ~in_bank[col_o.bank]) == '0, clk_i, rst_ni)
  `FY_ASSERT(a_row_one_entry, row_from_queue |-> $onehot(row_entry), clk_i, rst_ni)
  `FY_ASSERT(a_owner_in_open_bank, (owned_i & ~open_banks) == '0, clk_i, rst_ni)
  `FY_ASSERT(a_reserve_forcing, row_o.valid && row_o.reserve |-> cand_i[row_o.bank].miss_forcing,
             clk_i, rst_ni)
`ifndef SYNTHESIS
  logic slots_apart;
  logic inj_known;

  assign slots_apart = !(col_o.valid && row_o.valid) ||
      ((row_o.cmd inside {CMD_ACT, CMD_PRE, CMD_REFPB}) && (row_o.bank != col_o.bank));
  assign inj_known = inj_cmd_i inside {CMD_PREAB, CMD_REFAB, CMD_MRW, CMD_PDE, CMD_PDX, CMD_SRE,
                                       CMD_SRX};

  `FY_ASSERT(a_slots_differ_bank, slots_apart, clk_i, rst_ni)
  `FY_ASSERT(a_inj_known, inj_valid_i |-> inj_known, clk_i, rst_ni)
`endif
  `FY_ASSERT(a_hold_no_queue, hold_i |-> !col_o.valid && !row_from_queue, clk_i, rst_ni)
  `FY_ASSERT(a_inj_ready_valid, inj_ready_o |-> inj_valid_i, clk_i, rst_ni)
  `FY_ASSERT(a_ref_done_pending, ref_done_o |-> ref_pending_i || ref_pullin_i, clk_i, rst_ni)
  `FY_COVER(c_col_back_to_back_bank, col_o.valid ##1 col_o.valid && (col_o.bank == $past
                                     (col_o.bank)), clk_i, rst_ni)
  `FY_COVER(c_second_hit_used, col_o.valid && !first_used[col_o.bank], clk_i, rst_ni)
  `FY_COVER(c_urgent_force_pre, row_o.valid && row_o.reserve, clk_i, rst_ni)
  `FY_COVER(c_cap_block, row_o.valid && (row_o.cmd == CMD_PRE) && cap_block[row_o.bank], clk_i,
            rst_ni)

endmodule
