// Stage two of the pick: one column and one row-slot command among the sixteen banks.
module fy_sched_pick
  import fy_pkg::*;
  import fy_sched_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  sched_cand_t      [  NUM_BANKS-1:0] cand_i,
    input  sched_bank_t      [  NUM_BANKS-1:0] bank_i,
    input  sched_ready_t                       ready_i,
    input  sched_power_e                       power_i,
    input  logic                               dir_write_i,
    input  logic                               hold_i,
    // REFRESH
    input  logic                               ref_pending_i,
    input  logic                               ref_urgent_i,
    input  logic                               ref_pullin_i,
    input  logic             [     BANK_W-1:0] ref_bank_i,
    input  logic                               ref_all_i,
    output logic                               ref_done_o,
    output logic                               refab_done_o,
    // SEQUENCER
    input  logic                               inj_valid_i,
    input  phy_cmd_e                           inj_cmd_i,
    output logic                               inj_ready_o,
    output logic                               banks_idle_o,
    // ISSUE
    output sched_col_issue_t                   col_o,
    output logic             [QUEUE_IDX_W-1:0] col_idx_o,
    output logic             [      COL_W-1:0] col_col_o,
    output sched_row_issue_t                   row_o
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

  // STATE FROM THE LAST CYCLE
  logic                   last_col_valid_q;
  logic [QUEUE_IDX_W-1:0] last_col_idx_q;
  logic [  NUM_BANKS-1:0] row_busy_q;
  logic [  NUM_BANKS-1:0] col_from_q;
  logic [  NUM_BANKS-1:0] row_from_q;
  logic                   ref_mask_q;
  logic                   banks_idle_q;

  // GATES
  logic                   active;
  logic                   common_go;
  logic                   queue_col_go;
  logic                   queue_row_go;
  logic                   ref_go;

  assign active       = (power_i == PWR_ACTIVE);
  assign common_go    = active && ready_i.any_ok && ready_i.mrd_ok && !inj_valid_i;
  assign queue_col_go = common_go && !hold_i && !ref_all_i;
  assign queue_row_go = common_go && !hold_i && !ref_all_i;
  assign ref_go       = common_go && !ref_mask_q;

  // COLUMN CANDIDATES
  // The entry picked last cycle is still in the stage-one registers, so its
  // bank falls back to its second hit and keeps a column command every cycle.
  sched_hit_t [NUM_BANKS-1:0] hit;
  logic       [NUM_BANKS-1:0] first_used;
  logic       [NUM_BANKS-1:0] cap_block;
  logic       [NUM_BANKS-1:0] urgent_force;
  logic       [NUM_BANKS-1:0] ref_lock;
  logic       [NUM_BANKS-1:0] col_ok;

  always_comb begin
    logic first_ok;
    logic second_ok;
    logic [BG_W-1:0] bg;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bg = BG_W'(b >> BA_W);
      first_ok = cand_i[b].first.valid &&
          !(last_col_valid_q && (cand_i[b].first.idx == last_col_idx_q));
      second_ok = cand_i[b].second.valid &&
          !(last_col_valid_q && (cand_i[b].second.idx == last_col_idx_q));
      first_used[b] = first_ok;
      hit[b] = '0;
      if (first_ok) begin
        hit[b] = cand_i[b].first;
      end else if (second_ok) begin
        hit[b] = cand_i[b].second;
      end

      cap_block[b] = hit[b].valid && !hit[b].urgent && cand_i[b].older_miss &&
          (bank_i[b].streak >= hit[b].cap) && !bank_i[b].owned;
      urgent_force[b] = cand_i[b].miss.urgent && !hit[b].urgent && !bank_i[b].owned;
      ref_lock[b] = ref_pending_i && ref_urgent_i && !ref_mask_q && (ref_bank_i == BANK_W'(b));

      col_ok[b] = hit[b].valid && (hit[b].write == dir_write_i) && bank_i[b].open &&
          !row_busy_q[b] && bank_i[b].col_ready && ready_i.ccd_ok[bg] &&
          (hit[b].write ? ready_i.wr_ok : ready_i.rd_ok) && !cap_block[b] &&
          !urgent_force[b] && !ref_lock[b] && queue_col_go;
    end
  end

  // COLUMN PICK
  logic [NUM_BANKS-1:0] col_urgent;
  logic [NUM_BANKS-1:0] col_oldest;
  logic [NUM_BANKS-1:0] col_onehot;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      col_urgent[b] = col_ok[b] && hit[b].urgent;
      col_oldest[b] = col_ok[b] && first_used[b] && cand_i[b].oldest_hit;
    end
    if (col_urgent != '0) begin
      col_onehot = rr_pick(col_urgent, col_from_q);
    end else if (col_oldest != '0) begin
      col_onehot = first_set(col_oldest);
    end else begin
      col_onehot = rr_pick(col_ok, col_from_q);
    end
  end

  always_comb begin
    col_o     = '0;
    col_idx_o = '0;
    col_col_o = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (col_onehot[b]) begin
        col_o.valid = 1'b1;
        col_o.write = hit[b].write;
        col_o.bank  = BANK_W'(b);
        col_idx_o   = hit[b].idx;
        col_col_o   = hit[b].col;
      end
    end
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
      act_can[b] = cand_i[b].miss.valid && !bank_i[b].open && bank_i[b].act_ready &&
          ready_i.act_ok && bank_free[b];
      pre_can[b] = bank_i[b].open && bank_i[b].pre_ready && bank_free[b];
      miss_current = cand_i[b].miss.urgent || (cand_i[b].miss.write == dir_write_i);
      miss_pre = cand_i[b].miss.valid && (!cand_i[b].any_hit || cap_block[b] || urgent_force[b]);
      prepare_pre = !cand_i[b].any_hit && !cand_i[b].any_hit_other;
      act_ref_block = is_ref && (ref_urgent_i || !cand_i[b].miss.urgent);
      miss_cmd[b] = (act_can[b] && !act_ref_block) || (pre_can[b] && miss_pre);
      row_normal[b] = queue_row_go && miss_cmd[b] && miss_current && !(is_ref && ref_urgent_i);
      // A bank with work only for the other direction opens its row early,
      // so the next phase starts with hits.
      row_prepare[b] = queue_row_go && !miss_current && !is_ref &&
          ((act_can[b] && !act_ref_block) || (pre_can[b] && miss_pre && prepare_pre));
      row_urgent[b] = row_normal[b] && cand_i[b].miss.urgent;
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
    ref_entry_urgent = cand_i[ref_bank_i].miss.urgent || cand_i[ref_bank_i].first.urgent;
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
  logic [NUM_BANKS-1:0] row_onehot;
  logic                 row_from_queue;

  always_comb begin
    logic [BANK_W-1:0] bank;
    bank           = '0;
    row_o          = '0;
    row_onehot     = '0;
    row_from_queue = 1'b0;
    inj_ready_o    = 1'b0;
    ref_done_o     = 1'b0;
    refab_done_o   = 1'b0;
    if (inj_go) begin
      row_o.valid  = 1'b1;
      row_o.cmd    = inj_cmd_i;
      inj_ready_o  = 1'b1;
      refab_done_o = (inj_cmd_i == CMD_REFAB);
    end else if (preab_can) begin
      row_o.valid = 1'b1;
      row_o.cmd   = CMD_PREAB;
    end else if (refab_can) begin
      row_o.valid  = 1'b1;
      row_o.cmd    = CMD_REFAB;
      refab_done_o = 1'b1;
    end else if (ref_urgent_go) begin
      row_o.valid = 1'b1;
      row_o.cmd   = ref_refpb_can ? CMD_REFPB : CMD_PRE;
      row_o.bank  = ref_bank_i;
      ref_done_o  = ref_refpb_can;
    end else if (row_urgent != '0) begin
      row_onehot     = rr_pick(row_urgent, row_from_q);
      row_from_queue = 1'b1;
    end else if (ref_normal_refpb || ref_normal_pre) begin
      row_o.valid = 1'b1;
      row_o.cmd   = ref_normal_refpb ? CMD_REFPB : CMD_PRE;
      row_o.bank  = ref_bank_i;
      ref_done_o  = ref_normal_refpb;
    end else if (row_oldest != '0) begin
      row_onehot     = first_set(row_oldest);
      row_from_queue = 1'b1;
    end else if (row_normal != '0) begin
      row_onehot     = rr_pick(row_normal, row_from_q);
      row_from_queue = 1'b1;
    end else if (ref_pullin_go) begin
      row_o.valid = 1'b1;
      row_o.cmd   = CMD_REFPB;
      row_o.bank  = ref_bank_i;
      ref_done_o  = 1'b1;
    end else if (row_prepare != '0) begin
      row_onehot     = rr_pick(row_prepare, row_from_q);
      row_from_queue = 1'b1;
    end else if (row_idle != '0) begin
      row_onehot  = first_set(row_idle);
      row_o.valid = 1'b1;
      row_o.cmd   = CMD_PRE;
      row_o.bank  = bank_pointer(row_onehot);
    end

    bank = bank_pointer(row_onehot);
    if (row_from_queue) begin
      row_o.valid = 1'b1;
      row_o.bank  = bank;
      if (bank_i[bank].open) begin
        row_o.cmd     = CMD_PRE;
        row_o.reserve = urgent_force[bank];
        row_o.row     = cand_i[bank].miss.row;
      end else begin
        row_o.cmd = CMD_ACT;
        row_o.row = bank_i[bank].reserved ? bank_i[bank].reserved_row : cand_i[bank].miss.row;
      end
    end
  end

  // LAST-CYCLE STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_col_valid_q <= 1'b0;
      last_col_idx_q   <= '0;
      row_busy_q       <= '0;
      col_from_q       <= '0;
      row_from_q       <= '0;
      ref_mask_q       <= 1'b0;
      banks_idle_q     <= 1'b0;
    end else begin
      last_col_valid_q <= col_o.valid;
      last_col_idx_q <= col_idx_o;
      ref_mask_q <= ref_done_o || refab_done_o;
      banks_idle_q     <= !any_open && all_act_ready && ready_i.refpb_ok && ready_i.any_ok &&
          !row_o.valid && !col_o.valid;

      row_busy_q <= '0;
      if (row_o.valid) begin
        if (row_o.cmd inside {CMD_ACT, CMD_PRE, CMD_REFPB}) begin
          row_busy_q[row_o.bank] <= 1'b1;
        end else if (row_o.cmd == CMD_PREAB) begin
          row_busy_q <= '1;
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

  // ASSERTIONS
  `FY_ASSERT(a_col_onehot, $onehot0(col_onehot), clk_i, rst_ni)
  `FY_ASSERT(a_row_onehot, $onehot0(row_onehot), clk_i, rst_ni)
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
