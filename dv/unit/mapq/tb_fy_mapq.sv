// Unit testbench for the channel command queue.
`timescale 1ns / 1ps

module tb_fy_mapq;
  import fy_pkg::*;

  // PARAMETERS
  parameter int unsigned DEPTH = QUEUE_DEPTH;
  parameter int unsigned RT_PORT = MAX_PORTS;

  localparam int unsigned Period = 10;
  localparam int unsigned SettleDelay = 1;  // after driving, for combinational outputs
  localparam int unsigned MaxErrors = 20;
  localparam bit HasRt = RT_PORT < MAX_PORTS;
  localparam int unsigned NumPorts = HasRt ? RT_PORT + 1 : MAX_PORTS;
  localparam int unsigned PoolSize = 6;
  localparam int unsigned DrainLimit = 4000;  // cycles for the queue to empty at the end
  localparam int unsigned ReuseLimit = 200;
  localparam int unsigned OverMargin = DEPTH / 4;  // entries kept free of over-budget admissions

  typedef logic [DEPTH-1:0][DEPTH-1:0] matrix_t;
  typedef queue_entry_t [DEPTH-1:0] entries_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(Period / 2) clk = ~clk;

  // DUT
  ctrl_cfg_t                              cfg;
  logic                                   adm_valid;
  mem_req_t                               adm;
  logic                                   adm_in_budget;
  logic                                   space_gen;
  logic                                   space_rt;
  logic                                   spare_gen;
  logic                                   spare_rt;
  entries_t                               entry;
  matrix_t                                older;
  logic      [  QUEUE_IDX_W:0]            write_count;
  logic      [  QUEUE_IDX_W:0]            read_count;
  logic                                   empty;
  logic                                   col_valid;
  logic      [QUEUE_IDX_W-1:0]            col_idx;
  logic                                   done_valid;
  logic      [QUEUE_IDX_W-1:0]            done_idx;
  logic                                   rearm_valid;
  logic      [QUEUE_IDX_W-1:0]            rearm_idx;
  logic                                   wdb_rd_en;
  logic      [QUEUE_IDX_W-1:0]            wdb_rd_idx;
  logic      [ AXI_DATA_W-1:0]            wdb_rd_data;
  logic      [ AXI_STRB_W-1:0]            wdb_rd_strb;
  row_cmd_t                               row_cmd;
  logic      [  NUM_BANKS-1:0]            bank_open;
  logic      [  NUM_BANKS-1:0][ROW_W-1:0] bank_row;

  fy_mapq #(
      .DEPTH  (DEPTH),
      .RT_PORT(RT_PORT)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .adm_valid_i    (adm_valid),
      .adm_i          (adm),
      .adm_in_budget_i(adm_in_budget),
      .space_gen_o    (space_gen),
      .space_rt_o     (space_rt),
      .spare_gen_o    (spare_gen),
      .spare_rt_o     (spare_rt),
      .entry_o        (entry),
      .older_o        (older),
      .write_count_o  (write_count),
      .read_count_o   (read_count),
      .empty_o        (empty),
      .col_valid_i    (col_valid),
      .col_idx_i      (col_idx),
      .done_valid_i   (done_valid),
      .done_idx_i     (done_idx),
      .rearm_valid_i  (rearm_valid),
      .rearm_idx_i    (rearm_idx),
      .wdb_rd_en_i    (wdb_rd_en),
      .wdb_rd_idx_i   (wdb_rd_idx),
      .wdb_rd_data_o  (wdb_rd_data),
      .wdb_rd_strb_o  (wdb_rd_strb),
      .row_cmd_i      (row_cmd),
      .bank_open_i    (bank_open),
      .bank_row_i     (bank_row)
  );

  // The dependency matrix is compared bit for bit with the model.
  matrix_t dut_dep;

  assign dut_dep = u_dut.u_dep.dep_q;

  // ERRORS
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  function automatic void error(input string message);
    errors++;
    if (errors <= MaxErrors) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // INPUTS OF ONE CYCLE
  typedef struct packed {
    bit          adm;
    mem_req_t    req;
    bit          in_budget;
    bit          col;
    int unsigned col_idx;
    bit          done;
    int unsigned done_idx;
    bit          rearm;
    int unsigned rearm_idx;
  } cycle_in_t;

  typedef struct packed {
    int unsigned     idx;
    longint unsigned due;
  } phy_read_t;

  // QUEUE MODEL
  // Holds what the queue must contain after every rising edge, written from
  // the ordering and urgency rules. Methods keep their messages for the
  // bench to report.
  class queue_model;
    typedef struct packed {
      bit                    valid;
      bit                    write;
      bit                    issued;
      bit                    retried;
      logic [PORT_W-1:0]     port;
      logic [ROB_SLOT_W-1:0] slot;
      dram_addr_t            block;
      longint unsigned       seq;         // admission order
      longint unsigned       adm_cycle;
      int unsigned           deadline;
      bit                    rt_budget;   // real-time port within budget
      int unsigned           wait_bound;
      logic [AXI_DATA_W-1:0] data;
      logic [AXI_STRB_W-1:0] strb;
    } model_entry_t;

    model_entry_t                     slot                                          [DEPTH];
    bit                               dep                                           [DEPTH] [DEPTH];
    bit                               urgent                                        [DEPTH];
    bit                               forcing                                       [DEPTH];
    bit                               left_last_cycle                               [DEPTH];
    bit                               row_hit                                       [DEPTH];
    longint unsigned                  next_seq;
    phy_read_t                        phy_queue                                     [    $];
    bit                               wdb_expect;
    int unsigned                      wdb_expect_idx;
    logic            [AXI_DATA_W-1:0] wdb_expect_data;
    logic            [AXI_STRB_W-1:0] wdb_expect_strb;
    string                            messages                                      [    $];

    // settings of the behavioural scheduler and PHY
    int unsigned                      err_percent;
    int unsigned                      max_latency;

    // statistics
    int unsigned                      admitted;
    int unsigned                      left;
    int unsigned                      dropped;
    int unsigned                      picks;
    int unsigned                      rearms;
    int unsigned                      double_errors;
    int unsigned                      dep_admissions;
    int unsigned                      masked_leaves;
    int unsigned                      quick_reuse;
    int unsigned                      inherited_cycles;
    int unsigned                      own_urgent_cycles;
    int unsigned                      deadline_only_cycles;  // urgent, not forcing
    int unsigned                      deadlines_kept;
    int unsigned                      deadlines_dropped;
    int unsigned                      full_cycles;
    int unsigned                      reserve_cycles;
    int unsigned                      held_cycles;
    int unsigned                      margin_cycles;
    int unsigned                      rt_budget_urgent;
    int unsigned                      checks;
    int unsigned                      hit_checks;  // valid entries seen as row hits

    function new();
      next_seq = 0;
      err_percent = 10;
      max_latency = 12;
      admitted = 0;
      left = 0;
      dropped = 0;
      picks = 0;
      rearms = 0;
      double_errors = 0;
      dep_admissions = 0;
      masked_leaves = 0;
      quick_reuse = 0;
      inherited_cycles = 0;
      own_urgent_cycles = 0;
      deadline_only_cycles = 0;
      deadlines_kept = 0;
      deadlines_dropped = 0;
      full_cycles = 0;
      reserve_cycles = 0;
      held_cycles = 0;
      margin_cycles = 0;
      rt_budget_urgent = 0;
      checks = 0;
      hit_checks = 0;
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < DEPTH; i++) begin
        dropped += slot[i].valid ? 1 : 0;
        slot[i].valid = 1'b0;
        urgent[i] = 1'b0;
        forcing[i] = 1'b0;
        row_hit[i] = 1'b0;
        left_last_cycle[i] = 1'b0;
        for (int j = 0; j < DEPTH; j++) begin
          dep[i][j] = 1'b0;
        end
      end
      phy_queue.delete();
      wdb_expect = 1'b0;
    endfunction

    // Written from the address map of the specification, on the byte address.
    function dram_addr_t decode(input logic [BURST_ADDR_W-1:0] baddr, input bit hash);
      logic       [AXI_ADDR_W-1:0] addr;
      dram_addr_t                  block;

      addr = {baddr, 5'b0};
      block.row = addr[31:16];
      block.bank = addr[15:14];
      block.bg = addr[7:6];
      block.col = {addr[13:9], addr[5]};
      if (hash) begin
        block.bank = block.bank ^ block.row[1:0] ^ block.row[5:4] ^ block.row[9:8] ^
            block.row[13:12];
        block.bg = block.bg ^ block.row[3:2] ^ block.row[7:6] ^ block.row[11:10] ^ block.row[15:14];
      end
      return block;
    endfunction

    function int unsigned free_count();
      int unsigned count = 0;
      for (int i = 0; i < DEPTH; i++) begin
        count += slot[i].valid ? 0 : 1;
      end
      return count;
    endfunction

    function int lowest_free();
      for (int i = 0; i < DEPTH; i++) begin
        if (!slot[i].valid) begin
          return i;
        end
      end
      return -1;
    endfunction

    function bit eligible(input int unsigned i);
      for (int j = 0; j < DEPTH; j++) begin
        if (dep[i][j]) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function bit conflict(input int unsigned a, input int unsigned b);
      return (slot[a].block == slot[b].block) && (slot[a].write || slot[b].write);
    endfunction

    // Deadline units left in cycle c, counted in 16-cycle units from the
    // cycle after admission.
    function int unsigned remaining(input int unsigned i, input longint unsigned c);
      longint unsigned elapsed;

      elapsed = (c - slot[i].adm_cycle - 1) / 64'(DEADLINE_TICK);
      return (elapsed >= 64'(slot[i].deadline)) ? 0 : slot[i].deadline - 32'(elapsed);
    endfunction

    // A read with a wait bound B admitted in cycle N counts as waiting from
    // cycle N + B on, and is urgent one cycle later. A real-time entry
    // admitted within budget is urgent throughout.
    function bit own_urgent(input int unsigned i, input longint unsigned c,
                            input int unsigned thresh);
      bit by_deadline;
      bit by_wait;

      if (slot[i].rt_budget) return 1'b1;
      by_deadline = (slot[i].deadline != 0) && (remaining(i, c) < thresh);
      by_wait = !slot[i].write && (slot[i].wait_bound != 0) &&
          (c >= slot[i].adm_cycle + 64'(slot[i].wait_bound));
      return by_deadline || by_wait;
    endfunction

    // Only the real-time budget and the queue wait let an entry close rows
    // of other entries' hits, never a deadline.
    function bit own_forcing(input int unsigned i, input longint unsigned c);
      if (slot[i].rt_budget) return 1'b1;
      return !slot[i].write && (slot[i].wait_bound != 0) &&
          (c >= slot[i].adm_cycle + 64'(slot[i].wait_bound));
    endfunction

    // CHECKS
    function void check_state(input entries_t entry, input matrix_t older, input matrix_t dut_dep,
                              input int unsigned write_count, input int unsigned read_count,
                              input logic empty, input logic [AXI_DATA_W-1:0] wdb_data,
                              input logic [AXI_STRB_W-1:0] wdb_strb);
      int unsigned writes = 0;
      int unsigned reads = 0;

      checks++;
      for (int i = 0; i < DEPTH; i++) begin
        if (entry[i].valid !== slot[i].valid) begin
          messages.push_back($sformatf(
                             "entry %0d valid %b, expected %b", i, entry[i].valid, slot[i].valid));
          continue;
        end
        if (!slot[i].valid) begin
          continue;
        end
        writes += slot[i].write ? 1 : 0;
        reads += slot[i].write ? 0 : 1;
        if ((entry[i].write !== slot[i].write) || (entry[i].port !== slot[i].port) ||
            (entry[i].slot !== slot[i].slot) || (entry[i].bg !== slot[i].block.bg) ||
            (entry[i].bank !== slot[i].block.bank) || (entry[i].row !== slot[i].block.row) ||
            (entry[i].col !== slot[i].block.col)) begin
          messages.push_back($sformatf("entry %0d fields differ from the admitted request", i));
        end
        if (entry[i].bank_oh !== (NUM_BANKS'(1) << bank_index(
                slot[i].block.bg, slot[i].block.bank
            ))) begin
          messages.push_back($sformatf("entry %0d bank vector %b", i, entry[i].bank_oh));
        end
        if (entry[i].row_hit !== row_hit[i]) begin
          messages.push_back($sformatf(
                             "entry %0d row hit %b, expected %b", i, entry[i].row_hit, row_hit[i]));
        end
        hit_checks += row_hit[i] ? 1 : 0;
        if (entry[i].issued !== slot[i].issued) begin
          messages.push_back(
              $sformatf("entry %0d issued %b, expected %b", i, entry[i].issued, slot[i].issued));
        end
        if (entry[i].retried !== slot[i].retried) begin
          messages.push_back(
              $sformatf("entry %0d retried %b, expected %b", i, entry[i].retried, slot[i].retried));
        end
        if (entry[i].eligible !== eligible(i)) begin
          messages.push_back(
              $sformatf("entry %0d eligible %b, expected %b", i, entry[i].eligible, eligible(i)));
        end
        if (entry[i].urgent !== urgent[i]) begin
          messages.push_back($sformatf(
                             "entry %0d urgent %b, expected %b", i, entry[i].urgent, urgent[i]));
        end
        if (entry[i].forcing !== forcing[i]) begin
          messages.push_back($sformatf(
                             "entry %0d forcing %b, expected %b", i, entry[i].forcing, forcing[i]));
        end
        for (int j = 0; j < DEPTH; j++) begin
          if (dut_dep[i][j] !== dep[i][j]) begin
            messages.push_back(
                $sformatf(
                "dependency of entry %0d on %0d is %b, expected %b", i, j, dut_dep[i][j], dep[i][j]
                ));
          end
          if (slot[j].valid && (i != j) && (older[i][j] !== (slot[j].seq < slot[i].seq))) begin
            messages.push_back($sformatf("age of entry %0d against %0d is %b", i, j, older[i][j]));
          end
        end
      end
      if ((write_count != writes) || (read_count != reads)) begin
        messages.push_back($sformatf(
                           "counts %0d writes %0d reads, expected %0d and %0d",
                           write_count,
                           read_count,
                           writes,
                           reads
                           ));
      end
      if (empty !== ((writes + reads) == 0)) begin
        messages.push_back($sformatf("empty %b with %0d entries", empty, writes + reads));
      end
      if (wdb_expect && ((wdb_data !== wdb_expect_data) || (wdb_strb !== wdb_expect_strb))) begin
        messages.push_back($sformatf("write data of entry %0d differs", wdb_expect_idx));
      end
    endfunction

    function void check_space(input bit adm_now, input int unsigned reserve, input logic gen,
                              input logic rt, input logic gen_spare, input logic rt_spare);
      int unsigned free;
      int unsigned need;
      int unsigned held;
      int unsigned reserve_left;
      bit expect_gen;
      bit expect_rt;
      bit expect_gen_spare;
      bit expect_rt_spare;

      // Entries of the real-time port count against its reserve.
      free = free_count();
      need = 1 + (adm_now ? 1 : 0);
      held = 0;
      for (int i = 0; i < DEPTH; i++) begin
        held += (slot[i].valid && (slot[i].port == PORT_W'(RT_PORT))) ? 1 : 0;
      end
      reserve_left = (!HasRt || held >= reserve) ? 0 : reserve - held;
      expect_rt = free >= need;
      expect_gen = free >= need + reserve_left;
      expect_rt_spare = free >= need + OverMargin;
      expect_gen_spare = free >= need + reserve_left + OverMargin;
      if ((rt !== expect_rt) || (gen !== expect_gen)) begin
        messages.push_back(
            $sformatf(
            "space gen %b rt %b with %0d free, expected %b %b", gen, rt, free, expect_gen, expect_rt
            ));
      end
      if ((rt_spare !== expect_rt_spare) || (gen_spare !== expect_gen_spare)) begin
        messages.push_back($sformatf(
                           "spare gen %b rt %b with %0d free, expected %b %b",
                           gen_spare,
                           rt_spare,
                           free,
                           expect_gen_spare,
                           expect_rt_spare
                           ));
      end
      margin_cycles += (expect_gen && !expect_gen_spare) ? 1 : 0;
      full_cycles += (free == 0) ? 1 : 0;
      reserve_cycles += (expect_rt && !expect_gen) ? 1 : 0;
      held_cycles += (HasRt && expect_gen && (free < need + reserve)) ? 1 : 0;
    endfunction

    // An entry is never issued while an older entry to its block that it
    // conflicts with is still in the queue. This uses admission order only.
    function void check_pick(input int unsigned e);
      if (!slot[e].valid || slot[e].issued) begin
        messages.push_back($sformatf("pick of entry %0d that is not waiting", e));
        return;
      end
      for (int j = 0; j < DEPTH; j++) begin
        if (slot[j].valid && (j != e) && (slot[j].seq < slot[e].seq) && conflict(e, j)) begin
          messages.push_back($sformatf(
                             "entry %0d (%s) issued before older entry %0d (%s) to its block left",
                             e,
                             slot[e].write ? "write" : "read",
                             j,
                             slot[j].write ? "write" : "read"
                             ));
        end
      end
    endfunction

    // UPDATE
    function void step(input cycle_in_t in, input ctrl_cfg_t cfg, input longint unsigned c,
                       input row_cmd_t row_cmd, input logic [NUM_BANKS-1:0] open,
                       input logic [NUM_BANKS-1:0][ROW_W-1:0] rows);
      bit leave[DEPTH];
      bit next_urgent[DEPTH];
      bit next_forcing[DEPTH];
      dram_addr_t block;
      int unsigned deadline;
      bit rt_budget;
      int n;

      // row hits, from last cycle's row command and the live table
      if (row_cmd.valid) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (!slot[i].valid || !row_cmd.bank_oh[bank_index(
                  slot[i].block.bg, slot[i].block.bank
              )]) begin
            continue;
          end
          if (row_cmd.cmd == CMD_ACT) begin
            row_hit[i] = (slot[i].block.row == row_cmd.row);
          end else if (row_cmd.cmd inside {CMD_PRE, CMD_PREAB, CMD_REFPB, CMD_REFAB}) begin
            row_hit[i] = 1'b0;
          end
        end
      end

      for (int i = 0; i < DEPTH; i++) begin
        leave[i] = (in.col && (in.col_idx == i) && slot[i].write) ||
            (in.done && (in.done_idx == i));
      end

      // urgency one level per cycle
      for (int i = 0; i < DEPTH; i++) begin
        bit own;
        bit own_force;
        bit inherited;
        bit inherited_force;

        own = slot[i].valid && own_urgent(i, c, 32'(cfg.urgent_thresh));
        own_force = slot[i].valid && own_forcing(i, c);
        inherited = 1'b0;
        inherited_force = 1'b0;
        for (int k = 0; k < DEPTH; k++) begin
          inherited |= urgent[k] && dep[k][i];
          inherited_force |= forcing[k] && dep[k][i];
        end
        next_urgent[i] = slot[i].valid && !leave[i] && (own || inherited);
        next_forcing[i] = slot[i].valid && !leave[i] && (own_force || inherited_force);
        deadline_only_cycles += (urgent[i] && !forcing[i]) ? 1 : 0;
        own_urgent_cycles += (urgent[i] && own) ? 1 : 0;
        inherited_cycles += (urgent[i] && !own && inherited) ? 1 : 0;
      end

      // admission, with the deadline kept only within budget
      n = -1;
      block = decode(in.req.baddr, cfg.hash_en);
      deadline = in.in_budget ? 32'(in.req.deadline) : 0;
      rt_budget = HasRt && in.in_budget && (in.req.port == PORT_W'(RT_PORT));
      if (in.adm) begin
        bit any_dep;

        n = lowest_free();
        if (n < 0) begin
          messages.push_back("admission into a full queue");
        end else begin
          any_dep = 1'b0;
          quick_reuse += left_last_cycle[n] ? 1 : 0;
          for (int j = 0; j < DEPTH; j++) begin
            bit same;

            same = slot[j].valid && (slot[j].block == block) && (in.req.write || slot[j].write);
            dep[n][j] = same && !leave[j];
            any_dep |= dep[n][j];
            masked_leaves += (same && leave[j]) ? 1 : 0;
          end
          dep_admissions += any_dep ? 1 : 0;
          next_urgent[n] = rt_budget || ((deadline != 0) && (deadline < 32'(cfg.urgent_thresh)));
          next_forcing[n] = rt_budget;
          rt_budget_urgent += rt_budget ? 1 : 0;
          deadlines_kept += (deadline != 0) ? 1 : 0;
          deadlines_dropped += ((in.req.deadline != 0) && !in.in_budget) ? 1 : 0;
        end
      end

      // leave events clear columns
      for (int j = 0; j < DEPTH; j++) begin
        if (leave[j]) begin
          for (int i = 0; i < DEPTH; i++) begin
            if (i != n) begin
              dep[i][j] = 1'b0;
            end
          end
        end
      end

      // column command, with the write data read in the pick cycle
      wdb_expect = 1'b0;
      if (in.col) begin
        picks++;
        if (slot[in.col_idx].write) begin
          wdb_expect = 1'b1;
          wdb_expect_idx = in.col_idx;
          wdb_expect_data = slot[in.col_idx].data;
          wdb_expect_strb = slot[in.col_idx].strb;
          slot[in.col_idx].valid = 1'b0;
          left++;
        end else begin
          slot[in.col_idx].issued = 1'b1;
        end
      end
      if (in.done) begin
        slot[in.done_idx].valid = 1'b0;
        left++;
      end
      if (in.rearm) begin
        slot[in.rearm_idx].issued  = 1'b0;
        slot[in.rearm_idx].retried = 1'b1;
      end
      for (int i = 0; i < DEPTH; i++) begin
        left_last_cycle[i] = leave[i];
      end

      if (n >= 0) begin
        slot[n].valid = 1'b1;
        slot[n].write = in.req.write;
        slot[n].issued = 1'b0;
        slot[n].retried = 1'b0;
        slot[n].port = in.req.port;
        slot[n].slot = in.req.slot;
        slot[n].block = block;
        slot[n].seq = next_seq++;
        slot[n].adm_cycle = c;
        slot[n].deadline = deadline;
        slot[n].rt_budget = rt_budget;
        slot[n].wait_bound = 32'(cfg.queue_wait_bound);
        slot[n].data = in.req.data;
        slot[n].strb = in.req.strb;
        row_hit[n] = open[bank_index(block.bg, block.bank)] &&
            (rows[bank_index(block.bg, block.bank)] == block.row);
        admitted++;
      end

      for (int i = 0; i < DEPTH; i++) begin
        urgent[i]  = next_urgent[i];
        forcing[i] = next_forcing[i];
      end
    endfunction

    // BEHAVIOURAL SCHEDULER AND PHY
    // Picks a random waiting entry that the design marks eligible, so the
    // order check sees the design's own choice, and returns reads in pick
    // order after a random latency, failing some of them.
    function cycle_in_t schedule(input int unsigned pick_chance, input longint unsigned c,
                                 input logic [DEPTH-1:0] dut_eligible);
      cycle_in_t in;
      int unsigned candidates[$];
      longint unsigned due;

      in = '{default: '0};
      if ((phy_queue.size() != 0) && (phy_queue[0].due <= c)) begin
        phy_read_t head;
        bit failed;

        head   = phy_queue.pop_front();
        failed = $urandom_range(99) < err_percent;
        if (failed && !slot[head.idx].retried) begin
          in.rearm = 1'b1;
          in.rearm_idx = head.idx;
          rearms++;
        end else begin
          in.done = 1'b1;
          in.done_idx = head.idx;
          double_errors += failed ? 1 : 0;
        end
      end

      for (int i = 0; i < DEPTH; i++) begin
        if (slot[i].valid && !slot[i].issued && (dut_eligible[i] === 1'b1)) begin
          candidates.push_back(i);
        end
      end
      if ((candidates.size() != 0) && ($urandom_range(99) < pick_chance)) begin
        in.col = 1'b1;
        in.col_idx = candidates[$urandom_range(candidates.size()-1)];
        if (!slot[in.col_idx].write) begin
          due = c + longint'($urandom_range(2, max_latency));
          if ((phy_queue.size() != 0) && (phy_queue[$].due >= due)) begin
            due = phy_queue[$].due + 1;
          end
          phy_queue.push_back('{idx: in.col_idx, due: due});
        end
      end
      return in;
    endfunction

    function bit drained();
      return (free_count() == DEPTH) && (phy_queue.size() == 0);
    endfunction
  endclass

  queue_model model;

  // TEST SETTINGS
  string test_name = "random";
  int unsigned cycles = 20000;
  int unsigned adm_percent = 60;
  int unsigned pick_percent = 60;
  int unsigned write_percent = 40;
  int unsigned rt_percent = 20;
  int unsigned deadline_percent = 30;
  int unsigned max_deadline = 8;
  int unsigned phase_period = 500;
  int unsigned reset_percent = 0;  // chance per phase that a reset lands in it
  logic [BURST_ADDR_W-1:0] pool[PoolSize];
  int unsigned resets_done = 0;
  bit grant_pending = 1'b0;
  mem_req_t grant_req;
  bit grant_in_budget = 1'b0;
  int unsigned budget_percent = 70;  // grants made within the port's budget
  int unsigned row_cmd_percent = 10;

  // SCHEDULER ROW SIDE
  // The live open-row table changes at the edge that ends the pick cycle,
  // and the row command is broadcast in the cycle after its pick. Row
  // commands go to the banks of the pool and, often, to the bank of the
  // request being admitted.
  bit table_open[NUM_BANKS];
  logic [ROW_W-1:0] table_row[NUM_BANKS];
  row_cmd_t row_cmd_now;  // broadcast in this cycle
  int unsigned act_with_admit;  // ACT to its row picked in an admission cycle
  int unsigned pre_with_admit;  // PRE of its row picked in an admission cycle
  int unsigned admit_after_act;  // admission while an ACT to its bank is broadcast
  int unsigned admit_after_pre;

  function automatic void table_clear();
    for (int b = 0; b < NUM_BANKS; b++) begin
      table_open[b] = 1'b0;
      table_row[b]  = '0;
    end
    row_cmd_now = '0;
  endfunction

  function automatic row_cmd_t row_pick(input cycle_in_t in);
    row_cmd_t   pick;
    dram_addr_t block;
    bit         any_open;
    int         b;

    pick = '0;
    if ($urandom_range(99) >= row_cmd_percent) begin
      return pick;
    end
    if (in.adm && ($urandom_range(1) == 0)) begin
      block = model.decode(in.req.baddr, cfg.hash_en);
    end else begin
      block = model.decode(pool[$urandom_range(PoolSize-1)], cfg.hash_en);
    end
    b = int'(bank_index(block.bg, block.bank));
    any_open = 1'b0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      any_open |= table_open[k];
    end
    pick.valid = 1'b1;
    case ($urandom_range(
        11
    ))
      0: begin
        pick.cmd     = any_open ? CMD_PREAB : CMD_REFAB;
        pick.bank_oh = '1;
      end
      1: begin
        pick.cmd = CMD_MRW;  // no bank
      end
      default: begin
        pick.bank_oh = NUM_BANKS'(1) << b;
        if (table_open[b]) begin
          pick.cmd = CMD_PRE;
        end else if ($urandom_range(4) == 0) begin
          pick.cmd = CMD_REFPB;
        end else begin
          pick.cmd = CMD_ACT;
          pick.row = ($urandom_range(3) == 0) ? block.row ^ ROW_W'(1) : block.row;
        end
      end
    endcase
    return pick;
  endfunction

  // Runs after the model step of a cycle, and moves the row side to the next.
  function automatic void row_advance(input cycle_in_t in);
    row_cmd_t   pick;
    dram_addr_t block;
    int         b;

    pick = row_pick(in);
    if (in.adm) begin
      block = model.decode(in.req.baddr, cfg.hash_en);
      b = int'(bank_index(block.bg, block.bank));
      if (pick.valid && pick.bank_oh[b] && (pick.cmd == CMD_ACT) && (pick.row == block.row)) begin
        act_with_admit++;
      end
      if (pick.valid && pick.bank_oh[b] && (pick.cmd == CMD_PRE) && (table_row[b] == block.row))
        begin
        pre_with_admit++;
      end
      if (row_cmd_now.valid && row_cmd_now.bank_oh[b]) begin
        admit_after_act += (row_cmd_now.cmd == CMD_ACT) ? 1 : 0;
        admit_after_pre += (row_cmd_now.cmd inside {CMD_PRE, CMD_PREAB}) ? 1 : 0;
      end
    end

    for (int k = 0; k < NUM_BANKS; k++) begin
      if (pick.valid && pick.bank_oh[k]) begin
        if (pick.cmd == CMD_ACT) begin
          table_open[k] = 1'b1;
          table_row[k]  = pick.row;
        end else if (pick.cmd inside {CMD_PRE, CMD_PREAB}) begin
          table_open[k] = 1'b0;
        end
      end
    end
    row_cmd_now = pick;
  endfunction

  // REQUESTS
  function automatic mem_req_t new_request();
    mem_req_t req;
    int unsigned port;

    if (HasRt && ($urandom_range(99) < rt_percent)) begin
      port = RT_PORT;
    end else begin
      port = $urandom_range(NumPorts - 1);
      if (port == RT_PORT) begin
        port = 0;
      end
    end
    req.port = PORT_W'(port);
    req.write = (port == RT_PORT) ? 1'b0 : ($urandom_range(99) < write_percent);
    req.baddr = pool[$urandom_range(PoolSize-1)];
    req.slot = ROB_SLOT_W'($urandom);
    req.deadline = ($urandom_range(99) < deadline_percent) ?
        DEADLINE_W'($urandom_range(1, max_deadline)) : '0;
    req.strb = AXI_STRB_W'({$urandom});
    for (int w = 0; w < AXI_DATA_W / 32; w++) begin
      req.data[w*32+:32] = $urandom;
    end
    return req;
  endfunction

  // Blocks that differ from the first in one address bit each, so the match
  // must use every field. Some repeat the first. The channel bit stays zero.
  task automatic new_pool();
    logic [BURST_ADDR_W-1:0] base;
    int unsigned bit_index;

    base = BURST_ADDR_W'({$urandom});
    base[3] = 1'b0;
    pool[0] = base;
    for (int p = 1; p < PoolSize; p++) begin
      do begin
        bit_index = $urandom_range(BURST_ADDR_W - 1);
      end while (bit_index == 3);
      pool[p] = base ^ (BURST_ADDR_W'(1) << bit_index);
      if ($urandom_range(3) == 0) begin
        pool[p] = base;
      end
    end
  endtask

  // ONE CYCLE
  // Runs from one falling edge to the next. The state seen at the falling
  // edge is compared with the model, the inputs are driven, and the model is
  // moved to the state after the rising edge.
  task automatic report();
    while (model.messages.size() != 0) begin
      error(model.messages.pop_front());
    end
  endtask

  task automatic drive(input cycle_in_t in);
    adm_valid = in.adm;
    adm = in.req;
    adm_in_budget = in.in_budget;
    col_valid = in.col;
    col_idx = QUEUE_IDX_W'(in.col_idx);
    wdb_rd_en = in.col && model.slot[in.col_idx].write;
    wdb_rd_idx = QUEUE_IDX_W'(in.col_idx);
    done_valid = in.done;
    done_idx = QUEUE_IDX_W'(in.done_idx);
    rearm_valid = in.rearm;
    rearm_idx = QUEUE_IDX_W'(in.rearm_idx);
    row_cmd = row_cmd_now;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open[b] = table_open[b];
      bank_row[b]  = table_row[b];
    end
  endtask

  function automatic logic [DEPTH-1:0] eligible_now();
    logic [DEPTH-1:0] flags;
    for (int i = 0; i < DEPTH; i++) begin
      flags[i] = entry[i].eligible;
    end
    return flags;
  endfunction

  task automatic check_now();
    model.check_state(entry, older, dut_dep, int'(write_count), int'(read_count), empty,
                      wdb_rd_data, wdb_rd_strb);
    report();
  endtask

  task automatic step(input cycle_in_t in);
    check_now();
    drive(in);
    #(SettleDelay);
    model.check_space(in.adm, int'(cfg.rt_reserve), space_gen, space_rt, spare_gen, spare_rt);
    if (in.col) begin
      model.check_pick(in.col_idx);
    end
    model.step(in, cfg, cycle, row_cmd, bank_open, bank_row);
    report();
    row_advance(in);
    @(negedge clk);
    cycle++;
  endtask

  // Emulates the admission arbiter, which grants only with space and hands
  // the request over one cycle later.
  task automatic random_cycle(input bit admit_ok, input int unsigned pick_chance);
    cycle_in_t in;
    mem_req_t  req;

    in = model.schedule(pick_chance, cycle, eligible_now());
    in.adm = grant_pending && admit_ok;
    in.req = grant_req;
    in.in_budget = grant_in_budget;
    check_now();
    drive(in);
    #(SettleDelay);
    model.check_space(in.adm, int'(cfg.rt_reserve), space_gen, space_rt, spare_gen, spare_rt);
    if (in.col) begin
      model.check_pick(in.col_idx);
    end
    model.step(in, cfg, cycle, row_cmd, bank_open, bank_row);
    report();
    row_advance(in);
    grant_pending = 1'b0;
    if (admit_ok && ($urandom_range(99) < adm_percent)) begin
      req = new_request();
      if ((req.port == PORT_W'(RT_PORT)) ? space_rt : space_gen) begin
        grant_pending = 1'b1;
        grant_req = req;
        grant_in_budget = $urandom_range(99) < budget_percent;
      end
    end
    @(negedge clk);
    cycle++;
  endtask

  // RESET
  // The reset lands between edges, so the asynchronous clear is seen, and is
  // released together with an admission in the first cycle after it.
  task automatic reset_in_traffic();
    cycle_in_t   idle;
    int unsigned hold;

    idle = '{default: '0};
    #(Period / 4);
    rst_n = 1'b0;
    table_clear();
    drive(idle);
    model.reset();
    resets_done++;
    hold = $urandom_range(1, 4);
    for (int h = 0; h < hold; h++) begin
      @(negedge clk);
      cycle++;
      for (int i = 0; i < DEPTH; i++) begin
        if (entry[i].valid !== 1'b0 || entry[i].urgent !== 1'b0 || dut_dep[i] !== '0) begin
          error($sformatf("entry %0d not cleared by reset", i));
        end
      end
      if ((empty !== 1'b1) || (write_count !== '0) || (read_count !== '0) ||
          (space_gen !== 1'b1) || (space_rt !== 1'b1)) begin
        error("queue state not cleared by reset");
      end
    end
    rst_n = 1'b1;
    grant_pending = 1'b1;
    grant_req = new_request();
    grant_in_budget = $urandom_range(99) < budget_percent;
  endtask

  // DRAIN
  task automatic drain();
    int unsigned waited = 0;

    grant_pending = 1'b0;
    while (!model.drained() && (waited < DrainLimit)) begin
      random_cycle(1'b0, 100);
      waited++;
    end
    check_now();
    if (!model.drained()) begin
      error($sformatf(
            "queue did not drain within %0d cycles, %0d entries left",
            DrainLimit,
            DEPTH - model.free_count()
            ));
    end
    if (empty !== 1'b1) begin
      error("empty not set after the drain");
    end
  endtask

  // Serves a directed case to the end under the model's schedule
  task automatic drain_case(input string failure);
    int unsigned waited = 0;

    while (!model.drained() && (waited < ReuseLimit)) begin
      step(model.schedule(100, cycle, eligible_now()));
      waited++;
    end
    if (!model.drained()) begin
      error(failure);
    end
  endtask

  // RANDOM TRAFFIC
  task automatic new_phase();
    case ($urandom_range(
        5
    ))
      0: begin  // fill
        adm_percent  = 90;
        pick_percent = 5;
      end
      1: begin  // drain
        adm_percent  = 10;
        pick_percent = 90;
      end
      2: begin  // hold
        adm_percent  = 70;
        pick_percent = 0;
      end
      default: begin
        adm_percent  = $urandom_range(20, 90);
        pick_percent = $urandom_range(20, 90);
      end
    endcase
    if ($urandom_range(3) == 0) begin
      new_pool();
    end

    // Few real-time entries leave the reserve whole, many use it up.
    if (test_name == "full") begin
      rt_percent = ($urandom_range(1) == 0) ? 5 : 50;
    end
  endtask

  task automatic run_random();
    int unsigned reset_at = 0;

    for (int unsigned c = 0; c < cycles; c++) begin
      if ((c % phase_period) == 0) begin
        new_phase();
        reset_at = ($urandom_range(99) < reset_percent) ? c + $urandom_range(1, phase_period - 1) :
            0;
      end
      if ((reset_at != 0) && (c == reset_at)) begin
        reset_in_traffic();
      end
      random_cycle(1'b1, pick_percent);
    end
    drain();
  endtask

  // DIRECTED: ENTRY REUSE
  // W1(A) leaves at its WR in the cycle R2(A) is admitted, and W3(A) then
  // takes W1's entry. R2 must not wait on the new owner of that entry, and W3
  // must wait on R2. The second form has a read leave at its data return in
  // the cycle a write to its block is admitted, and a read reuse its entry.
  function automatic mem_req_t directed_request(input bit write, input int unsigned pool_idx);
    mem_req_t req;

    req = new_request();
    req.write = write;
    req.port = '0;
    req.deadline = '0;
    req.baddr = pool[pool_idx];
    return req;
  endfunction

  task automatic run_reuse(input bit read_leaves);
    cycle_in_t   in;
    int unsigned first;
    int unsigned second;
    int unsigned third;

    pool[1] = pool[0] ^ BURST_ADDR_W'(16);

    // an unrelated entry below keeps the lowest free index away from zero
    in = '{default: '0};
    in.adm = 1'b1;
    in.req = directed_request(1'b1, 1);
    step(in);

    in = '{default: '0};
    in.adm = 1'b1;
    in.req = directed_request(!read_leaves, 0);
    first = 1;
    step(in);

    in = '{default: '0};
    step(in);
    if (!entry[first].eligible) begin
      error("first entry to the block is not eligible");
    end

    if (read_leaves) begin
      in = '{default: '0};
      in.col = 1'b1;
      in.col_idx = first;
      step(in);
      in = '{default: '0};
      step(in);

      // data returns while a write to the block is admitted
      in = '{default: '0};
      in.done = 1'b1;
      in.done_idx = first;
      in.adm = 1'b1;
      in.req = directed_request(1'b1, 0);
      second = 2;
      step(in);
      if (dut_dep[second] != '0) begin
        error("write admitted as the read left waits on something");
      end

      // a read takes the freed entry
      in = '{default: '0};
      in.adm = 1'b1;
      in.req = directed_request(1'b0, 0);
      third = first;
      step(in);
      if (!dut_dep[third][second]) begin
        error("read in the reused entry does not wait on the write");
      end
      if (dut_dep[second] != '0) begin
        error("write waits on the new owner of the freed entry");
      end
    end else begin
      // W1 leaves at its WR while R2 is admitted
      in = '{default: '0};
      in.col = 1'b1;
      in.col_idx = first;
      in.adm = 1'b1;
      in.req = directed_request(1'b0, 0);
      second = 2;
      step(in);
      if (dut_dep[second] != '0) begin
        error("R2 waits on the entry that left in its admission cycle");
      end

      // W3 takes W1's entry
      in = '{default: '0};
      in.adm = 1'b1;
      in.req = directed_request(1'b1, 0);
      third = first;
      step(in);
      if (!dut_dep[third][second]) begin
        error("W3 does not wait on R2");
      end
      if (dut_dep[second] != '0) begin
        error("R2 waits on W3");
      end
      if (!entry[second].eligible || entry[third].eligible) begin
        error("R2 must be eligible and W3 not");
      end
    end

    // everything must leave
    drain_case("entry reuse case did not drain, so entries wait on each other");
  endtask

  // DIRECTED: RETRY BEHIND A LATER WRITE
  // R(A) fails once in the cycle W(A) is admitted. W must wait through the
  // retry, and is released in the cycle after the second return, here a
  // failed one, while a read admitted in that cycle waits on W only.
  task automatic run_retry();
    cycle_in_t   in;
    int unsigned read_idx;
    int unsigned write_idx;
    int unsigned late_idx;

    in = '{default: '0};
    in.adm = 1'b1;
    in.req = directed_request(1'b0, 0);
    read_idx = 0;
    step(in);

    in = '{default: '0};
    in.col = 1'b1;
    in.col_idx = read_idx;
    step(in);
    in = '{default: '0};
    step(in);

    // first failure beside the write admission
    in = '{default: '0};
    in.rearm = 1'b1;
    in.rearm_idx = read_idx;
    in.adm = 1'b1;
    in.req = directed_request(1'b1, 0);
    write_idx = 1;
    step(in);
    if (!dut_dep[write_idx][read_idx]) begin
      error("write admitted beside a failed return does not wait on the read");
    end
    if (entry[read_idx].issued || !entry[read_idx].retried || !entry[read_idx].eligible) begin
      error("re-armed read is not waiting for its retry");
    end

    // retry
    in = '{default: '0};
    in.col = 1'b1;
    in.col_idx = read_idx;
    step(in);
    in = '{default: '0};
    step(in);
    if (entry[write_idx].eligible) begin
      error("write released before the retry returned");
    end

    // second failure leaves, beside a read admission to the block
    in = '{default: '0};
    in.done = 1'b1;
    in.done_idx = read_idx;
    in.adm = 1'b1;
    in.req = directed_request(1'b0, 0);
    late_idx = 2;
    step(in);
    if (!entry[write_idx].eligible) begin
      error("write not released in the cycle after the second return");
    end
    if (!dut_dep[late_idx][write_idx] || dut_dep[late_idx][read_idx]) begin
      error("read admitted beside the leave waits on the wrong entries");
    end

    drain_case("retry case did not drain");
  endtask

  // DIRECTED: DEADLINES AND BUDGET
  // Two reads to separate blocks carry a deadline below the threshold. The
  // one admitted within budget is urgent at once, and the one admitted over
  // budget stays calm until its queue wait runs out. Then a write admitted
  // over budget must still inherit urgency from a read that waits on it.
  function automatic mem_req_t budget_request(input bit write, input int unsigned pool_idx,
                                              input int unsigned deadline);
    mem_req_t req;

    req = directed_request(write, pool_idx);
    req.deadline = DEADLINE_W'(deadline);
    return req;
  endfunction

  task automatic budget_admit(input mem_req_t req, input bit in_budget);
    cycle_in_t in;

    in = '{default: '0};
    in.adm = 1'b1;
    in.req = req;
    in.in_budget = in_budget;
    step(in);
  endtask

  task automatic run_budget();
    cycle_in_t   idle;
    int unsigned kept_idx;
    int unsigned dropped_idx;
    int unsigned write_idx;
    int unsigned read_idx;

    idle = '{default: '0};
    for (int k = 1; k < 4; k++) begin
      pool[k] = pool[0] ^ BURST_ADDR_W'(16 * k);
    end

    // same deadline, either side of the budget
    kept_idx = 0;
    budget_admit(budget_request(1'b0, 1, 2), 1'b1);
    dropped_idx = 1;
    budget_admit(budget_request(1'b0, 2, 2), 1'b0);
    step(idle);
    if (!entry[kept_idx].urgent || entry[dropped_idx].urgent) begin
      error("a deadline was not kept within budget only");
    end

    // the over-budget read is bounded by the queue wait alone
    repeat (int'(cfg.queue_wait_bound) - 4) step(idle);
    if (entry[dropped_idx].urgent) begin
      error("read admitted over budget turned urgent before its queue wait");
    end
    repeat (4) step(idle);
    if (!entry[dropped_idx].urgent) begin
      error("read admitted over budget did not turn urgent at its queue wait");
    end

    // inheritance from a read within budget to a write over budget
    write_idx = 2;
    budget_admit(budget_request(1'b1, 3, 8), 1'b0);
    step(idle);
    if (entry[write_idx].urgent) begin
      error("write admitted over budget is urgent on its own");
    end
    read_idx = 3;
    budget_admit(budget_request(1'b0, 3, 2), 1'b1);
    if (!entry[read_idx].urgent || !dut_dep[read_idx][write_idx]) begin
      error("urgent read does not wait on the write admitted over budget");
    end
    step(idle);
    if (!entry[write_idx].urgent) begin
      error("write admitted over budget did not inherit urgency");
    end

    drain_case("budget case did not drain");
  endtask

  // DIRECTED: REAL-TIME URGENCY
  // At the reset values of URGENCY, real-time reads admitted within budget
  // with no deadline and with the longest deadline are urgent from the
  // cycle after admission and stay urgent. A real-time read over budget, a
  // general write over budget and a general read within budget behind it,
  // all without a deadline, stay calm.
  task automatic run_rt_urgent();
    cycle_in_t   idle;
    mem_req_t    req;

    idle = '{default: '0};
    for (int k = 1; k < 4; k++) begin
      pool[k] = pool[0] ^ BURST_ADDR_W'(16 * k);
    end
    for (int k = 0; k < 5; k++) begin
      req = budget_request(k == 3, (k < 3) ? k : 3, (k == 1) ? 255 : 0);
      req.port = (HasRt && k < 3) ? PORT_W'(RT_PORT) : '0;
      budget_admit(req, !(k inside {2, 3}));
    end
    for (int check = 0; check < 2; check++) begin
      for (int k = 0; k < 5; k++) begin
        if (entry[k].urgent !== (HasRt && k < 2)) begin
          error($sformatf(
                "entry %0d urgent %b %0d cycles after its admission",
                k,
                entry[k].urgent,
                5 - k + check * 300
                ));
        end
      end
      repeat (300) step(idle);
    end

    drain_case("real-time urgency case did not drain");
  endtask

  // MAIN
  initial begin
    cycle_in_t idle;

    model = new();
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", cycles));

    cfg = '0;
    cfg.hash_en = 1'($urandom_range(1));
    cfg.urgent_thresh = DEADLINE_W'($urandom_range(1, 4));
    cfg.queue_wait_bound = ($urandom_range(1) == 0) ? 16'd0 : 16'($urandom_range(20, 300));
    cfg.rt_reserve = HasRt ? QUEUE_IDX_W'($urandom_range(0, DEPTH / 4)) : '0;
    new_pool();
    table_clear();
    act_with_admit = 0;
    pre_with_admit = 0;
    admit_after_act = 0;
    admit_after_pre = 0;
    idle = '{default: '0};
    drive(idle);

    case (test_name)
      "random", "reuse", "retry": begin
      end
      "errors": begin
        model.err_percent = 60;
        model.max_latency = 30;
      end
      "urgency": begin
        cfg.urgent_thresh = 3;
        cfg.queue_wait_bound = 16'($urandom_range(20, 60));
        deadline_percent = 50;
        max_deadline = 6;
        write_percent = 60;
      end
      "full": begin
        cfg.rt_reserve = HasRt ? QUEUE_IDX_W'($urandom_range(1, DEPTH / 4)) : '0;
        rt_percent = 50;
        phase_period = 300;
      end
      "reset": begin
        reset_percent = 60;
      end
      "rowhit": begin
        row_cmd_percent = 40;
      end
      "budget": begin
        cfg.urgent_thresh = 3;
        cfg.queue_wait_bound = 16'd100;
      end
      "rt_urgent": begin
        cfg.urgent_thresh = 4;
        cfg.queue_wait_bound = 16'd1024;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("test %s depth %0d rt_port %0d hash %0d thresh %0d wait %0d reserve %0d", test_name,
             DEPTH, RT_PORT, cfg.hash_en, cfg.urgent_thresh, cfg.queue_wait_bound, cfg.rt_reserve);

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "reuse") begin
      run_reuse(1'b0);
      step(idle);
      run_reuse(1'b1);
    end else if (test_name == "retry") begin
      model.err_percent = 0;
      run_retry();
    end else if (test_name == "budget") begin
      model.err_percent = 0;
      run_budget();
    end else if (test_name == "rt_urgent") begin
      model.err_percent = 0;
      run_rt_urgent();
    end else begin
      run_random();
    end
    check_now();

    $display("admitted %0d left %0d dropped %0d picks %0d rearms %0d second errors %0d",
             model.admitted, model.left, model.dropped, model.picks, model.rearms,
             model.double_errors);
    $display("dependent admissions %0d masked leaves %0d reuse next cycle %0d",
             model.dep_admissions, model.masked_leaves, model.quick_reuse);
    $display("urgent cycles own %0d inherited %0d, full cycles %0d reserve cycles %0d resets %0d",
             model.own_urgent_cycles, model.inherited_cycles, model.full_cycles,
             model.reserve_cycles, resets_done);
    $display("urgent cycles without forcing %0d", model.deadline_only_cycles);
    $display("cycles with general space only through real-time entries held %0d",
             model.held_cycles);
    $display("deadlines kept within budget %0d, dropped over budget %0d", model.deadlines_kept,
             model.deadlines_dropped);
    $display("cycles with space but not the margin %0d, real-time admissions within budget %0d",
             model.margin_cycles, model.rt_budget_urgent);

    // the run must have exercised what it is named for
    if ((model.admitted == 0) ||
        (model.admitted != model.left + model.dropped + (DEPTH - model.free_count()))) begin
      error($sformatf(
            "%0d admitted but %0d left and %0d dropped by reset",
            model.admitted,
            model.left,
            model.dropped
            ));
    end
    if ((model.dep_admissions == 0) ||
        (!(test_name inside {"retry", "budget", "rt_urgent"}) && (model.masked_leaves == 0))) begin
      error("no dependent admission or no leave in an admission cycle was seen");
    end
    if (!(test_name inside {"reuse", "retry", "budget", "rt_urgent"}) &&
        ((model.rearms == 0) || (model.quick_reuse == 0))) begin
      error("no re-arm or no entry reuse in the next cycle was seen");
    end
    if ((test_name == "urgency") && ((model.inherited_cycles == 0) ||
                                     (model.own_urgent_cycles == 0))) begin
      error("urgency test saw no inherited or no own urgency");
    end
    if ((test_name == "urgency") && (model.deadline_only_cycles == 0)) begin
      error("urgency test saw no urgency from a deadline alone");
    end
    if ((test_name inside {"urgency", "budget"}) && ((model.deadlines_kept == 0) ||
                                                     (model.deadlines_dropped == 0))) begin
      error("no deadline was both kept within budget and dropped over budget");
    end
    if ((test_name == "full") && ((model.full_cycles == 0) ||
                                  (HasRt && (model.reserve_cycles == 0)))) begin
      error("full test never filled the queue or never used the reserve");
    end
    if ((test_name == "full") && HasRt && (model.held_cycles == 0)) begin
      error("full test never gave general space through real-time entries held");
    end
    if ((test_name == "full") && (model.margin_cycles == 0)) begin
      error("full test never had space without the margin");
    end
    if ((test_name == "rt_urgent") && HasRt && (model.rt_budget_urgent != 2)) begin
      error("rt_urgent test did not admit two real-time reads within budget");
    end
    if ((test_name == "reset") && (resets_done == 0)) begin
      error("reset test saw no reset");
    end
    $display(
        "row hits checked %0d; ACT %0d and PRE %0d of its row picked with an admission, admissions with an ACT %0d or PRE %0d broadcast",
        model.hit_checks, act_with_admit, pre_with_admit, admit_after_act, admit_after_pre);
    if ((test_name == "rowhit") && ((model.hit_checks == 0) || (act_with_admit == 0) ||
                                    (pre_with_admit == 0) || (admit_after_act == 0) ||
                                    (admit_after_pre == 0))) begin
      error("rowhit test missed a row command case");
    end

    if ((errors == 0) && (model.checks > 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
