// Unit testbench of the command scheduler with a queue model, a refresh model and a timing checker.
module tb_fy_sched;
  import fy_pkg::*;

  localparam int unsigned DEPTH = QUEUE_DEPTH;
  localparam int unsigned RD_LATENCY = 10;  // RD pick to done, PHY latency 8 plus return
  localparam int unsigned REF_LIMIT_INTERVALS = 33;
  localparam longint NEVER = -1000000;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  // DUT SIGNALS
  timing_t                                   timing;
  ctrl_cfg_t                                 cfg;
  port_cfg_t    [  MAX_PORTS-1:0]            port_cfg;
  queue_entry_t [      DEPTH-1:0]            entry;
  logic         [      DEPTH-1:0][DEPTH-1:0] older;
  logic         [  QUEUE_IDX_W:0]            write_count;
  logic                                      rt_wait;
  logic                                      col_valid;
  logic         [QUEUE_IDX_W-1:0]            col_idx;
  logic                                      wdb_rd_en;
  logic         [QUEUE_IDX_W-1:0]            wdb_rd_idx;
  logic         [ AXI_DATA_W-1:0]            wdb_rd_data;
  logic         [ AXI_STRB_W-1:0]            wdb_rd_strb;
  logic                                      tag_valid;
  logic         [QUEUE_IDX_W-1:0]            tag_idx;
  logic                                      ref_pending;
  logic                                      ref_urgent;
  logic                                      ref_pullin;
  logic         [     BANK_W-1:0]            ref_bank;
  logic                                      ref_all;
  logic                                      ref_hold;
  logic                                      ref_done;
  logic                                      refab_done;
  logic                                      hold;
  logic                                      inj_valid;
  phy_cmd_t                                  inj_cmd;
  logic                                      inj_ready;
  logic                                      banks_idle;
  phy_cmd_t     [            1:0]            phy_cmd;
  logic                                      phy_wr_valid;
  logic         [ AXI_DATA_W-1:0]            phy_wr_data;
  logic         [ AXI_STRB_W-1:0]            phy_wr_strb;
  row_cmd_t                                  row_cmd;
  logic         [  NUM_BANKS-1:0]            bank_open_live;
  logic         [  NUM_BANKS-1:0][ROW_W-1:0] bank_row_live;

  fy_sched #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .timing_i      (timing),
      .cfg_i         (cfg),
      .port_cfg_i    (port_cfg),
      .entry_i       (entry),
      .older_i       (older),
      .write_count_i (write_count),
      .rt_wait_i     (rt_wait),
      .col_valid_o   (col_valid),
      .col_idx_o     (col_idx),
      .wdb_rd_en_o   (wdb_rd_en),
      .wdb_rd_idx_o  (wdb_rd_idx),
      .wdb_rd_data_i (wdb_rd_data),
      .wdb_rd_strb_i (wdb_rd_strb),
      .tag_valid_o   (tag_valid),
      .tag_idx_o     (tag_idx),
      .ref_pending_i (ref_pending),
      .ref_urgent_i  (ref_urgent),
      .ref_pullin_i  (ref_pullin),
      .ref_bank_i    (ref_bank),
      .ref_all_i     (ref_all),
      .ref_hold_i    (ref_hold),
      .ref_done_o    (ref_done),
      .refab_done_o  (refab_done),
      .hold_i        (hold),
      .inj_valid_i   (inj_valid),
      .inj_cmd_i     (inj_cmd),
      .inj_ready_o   (inj_ready),
      .banks_idle_o  (banks_idle),
      .phy_cmd_o     (phy_cmd),
      .phy_wr_valid_o(phy_wr_valid),
      .phy_wr_data_o (phy_wr_data),
      .phy_wr_strb_o (phy_wr_strb),
      .row_cmd_o     (row_cmd),
      .bank_open_o   (bank_open_live),
      .bank_row_o    (bank_row_live)
  );

  // TEST KNOBS
  string       test_name;
  int unsigned run_cycles;
  int unsigned watchdog;
  int unsigned rearm_pct;  // read returns that fail once, percent
  int unsigned urgent_pct;  // requests with a short deadline, percent
  int unsigned hazard_rows;  // small address space for same-block hazards, zero off
  int unsigned admit_pct;  // cycles that offer a request, percent
  bit          sequencer_on;  // hold windows, switch and power-down sequences
  bit          reset_on;  // controller reset in mid-traffic
  bit          directed;  // requests come from the test, not from refill
  bit          ref_at_release;  // refresh pending as each reset ends
  longint      measure_from;
  longint      measure_to;
  real         util_target;

  // STATISTICS
  longint      cycle;
  int unsigned errors;
  longint      col_in_window;
  longint      act_count;
  longint      pre_count;
  longint      refpb_count;
  longint      refab_count;
  longint      idle_pre_count;
  longint      pullin_count;
  longint      served;
  longint      admitted;
  longint      rearmed;
  longint      same_bank_b2b;
  longint      urgent_rivals;  // cycles with urgent misses to two rows of one bank
  int unsigned resets_done;
  int unsigned sequences_done;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int unsigned eff(input logic [TIMER_W-1:0] value);
    return (value == 0) ? 1 : int'(value);
  endfunction

  function automatic int unsigned refresh_interval();
    return (timing.t_refipb == 0) ? 1 : int'(timing.t_refipb);
  endfunction

  // ---------------------------------------------------------------------------
  // TRAFFIC SOURCE
  typedef struct {
    bit          write;
    int unsigned port;
    dram_addr_t  addr;
    int          deadline;  // cycles, negative none
  } request_t;

  request_t        pending_requests                                                 [        $];
  int unsigned     seq_next                                                         [MAX_PORTS];
  longint unsigned seq_base                                                         [MAX_PORTS];
  int unsigned     seq_port;
  bit              admit_enable;
  bit              first_after_reset;  // next queue step is the first after a reset
  int              first_after_reset_slot;

  // Sequential streams decode through the address map, channel bit zero.
  function automatic dram_addr_t decode(input longint unsigned byte_addr);
    logic [BURST_ADDR_W-1:0] baddr;
    baddr = BURST_ADDR_W'(byte_addr >> BURST_OFFSET_W);
    return addr_decode(baddr, 1'b0);
  endfunction

  function automatic void refill();
    request_t request;
    longint unsigned byte_addr;
    if (directed) return;
    while (pending_requests.size() < 8) begin
      request = '{write: 1'b0, port: 0, addr: '0, deadline: -1};
      if (test_name == "seq" || test_name == "seqrand") begin
        // One 2 KB read per port in turn, 32 requests per channel.
        request.port = seq_port;
        for (int k = 0; k < 32; k++) begin
          // Channel 0 blocks of the 2 KB transfer: bit 8 stays zero.
          byte_addr = longint'(seq_base[seq_port]) + longint'(seq_next[seq_port]) * 2048 +
              ((k / 8) * 512) + (k % 8) * 32;
          request.addr = decode(byte_addr);
          pending_requests.push_back(request);
        end
        if (test_name == "seq") begin
          seq_next[seq_port]++;
        end else begin
          seq_next[seq_port] = $urandom_range(0, (1 << 20) - 1);
        end
        seq_port = (seq_port + 1) % MAX_PORTS;
      end else if (test_name == "b2b") begin
        // One bank, one row, reads only.
        for (int k = 0; k < 64; k++) begin
          request.addr = '{row: 16'h0123, bank: 2'd1, bg: 2'd2, col: COL_W'(k)};
          pending_requests.push_back(request);
        end
      end else if (test_name == "b2b_winners") begin
        // Reads to two banks of different groups, one row each.
        for (int k = 0; k < 16; k++) begin
          if ($urandom_range(0, 3) != 0) begin
            request.addr = '{row: 16'h0123, bank: 2'd2, bg: 2'd1, col: COL_W'($urandom)};
          end else begin
            request.addr = '{row: 16'h0456, bank: 2'd3, bg: 2'd2, col: COL_W'($urandom)};
          end
          pending_requests.push_back(request);
        end
      end else if (test_name == "admit_act") begin
        // Reads in runs of one to six to one of two rows in one of two banks,
        // so row commands meet admissions to the same row.
        request.port = $urandom_range(0, MAX_PORTS - 1);
        request.addr = bank_address(($urandom_range(0, 1) == 0) ? 2 : 13,
                                    ROW_W'(16'h0200 + $urandom_range(0, 1)), 0);
        for (int k = $urandom_range(1, 6); k > 0; k--) begin
          request.addr.col = COL_W'($urandom);
          pending_requests.push_back(request);
        end
      end else if (test_name == "rowfight") begin
        // One bank, rows 40 to 45, 1 to 4 bursts, 60% reads. With a short
        // queue wait most reads turn urgent as misses to different rows.
        request.write = ($urandom_range(0, 99) < 40);
        request.port = $urandom_range(0, MAX_PORTS - 1);
        request.addr.bg = 2'd0;
        request.addr.bank = 2'd1;
        request.addr.row = ROW_W'($urandom_range(40, 45));
        request.addr.col = COL_W'($urandom_range(0, 15) * 4);
        for (int k = $urandom_range(1, 4); k > 0; k--) begin
          pending_requests.push_back(request);
          request.addr.col = request.addr.col + 1'b1;
        end
      end else begin
        // 64-byte requests, two bursts in one row, 2:1 reads to writes.
        request.write = ($urandom_range(0, 2) == 0);
        request.port = $urandom_range(0, MAX_PORTS - 1);
        request.addr.bg = $urandom_range(0, 3);
        request.addr.bank = $urandom_range(0, 3);
        if (hazard_rows != 0) begin
          request.addr.row = ROW_W'($urandom_range(0, hazard_rows - 1));
          request.addr.col = COL_W'($urandom_range(0, 3) * 2);
        end else begin
          request.addr.row = ROW_W'($urandom);
          request.addr.col = COL_W'($urandom_range(0, 31) * 2);
        end
        if ($urandom_range(0, 99) < urgent_pct) begin
          request.deadline = $urandom_range(20, 200);
        end
        pending_requests.push_back(request);
        request.addr.col[0] = 1'b1;
        pending_requests.push_back(request);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // QUEUE MODEL
  // Behaves like the command queue as seen by the scheduler: age order,
  // dependency vectors from the 32-byte address match, write leave at WR,
  // read leave when its data returns, re-arm with the old age.
  typedef struct {
    longint due;
    int     idx;
  } return_t;

  bit                      q_valid    [DEPTH];
  bit                      q_write    [DEPTH];
  bit                      q_issued   [DEPTH];
  bit                      q_retried  [DEPTH];
  bit                      q_urgent   [DEPTH];
  bit                      q_forcing  [DEPTH];  // urgent by queue wait, may close rows of hits
  bit                      q_row_hit  [DEPTH];
  int unsigned             q_port     [DEPTH];
  dram_addr_t              q_addr     [DEPTH];
  longint                  q_stamp    [DEPTH];
  bit          [DEPTH-1:0] q_deps     [DEPTH];
  int                      q_deadline [DEPTH];
  longint                  q_wait     [DEPTH];
  longint                  q_admitted [DEPTH];
  bit          [    255:0] q_data     [DEPTH];
  bit          [     31:0] q_strb     [DEPTH];
  longint                  stamp_next;
  return_t                 returns    [    $];
  bit                      hold_model;

  // ADMISSIONS MET BY A ROW COMMAND
  typedef struct {
    int               idx;
    longint           stamp;
    int               bank;
    logic [ROW_W-1:0] row;
  } admission_t;

  admission_t admitted_now     [$];  // at this edge
  admission_t admitted_last    [$];  // at the last edge
  admission_t act_watch        [$];
  admission_t pre_watch        [$];
  longint     act_same_cycle;
  longint     pre_same_cycle;
  longint     act_watch_served;
  longint     pre_watch_served;

  function automatic bit same_block(input dram_addr_t a, input dram_addr_t b);
    return a == b;
  endfunction

  function automatic void queue_clear();
    for (int i = 0; i < DEPTH; i++) begin
      q_valid[i]   = 1'b0;
      q_issued[i]  = 1'b0;
      q_urgent[i]  = 1'b0;
      q_forcing[i] = 1'b0;
      q_row_hit[i] = 1'b0;
      q_deps[i]    = '0;
    end
    returns.delete();
    admitted_now.delete();
    admitted_last.delete();
    act_watch.delete();
    pre_watch.delete();
  endfunction

  function automatic int entry_bank(input int i);
    return int'(bank_index(q_addr[i].bg, q_addr[i].bank));
  endfunction

  // ROW-HIT BITS
  // An admission compares against the live table. In the cycle after a row
  // command, the entries of its banks are rewritten from the broadcast, the
  // one admitted in the pick cycle included.
  function automatic bit table_hit(input dram_addr_t addr);
    int b;
    b = int'(bank_index(addr.bg, addr.bank));
    return bank_open_live[b] && (bank_row_live[b] == addr.row);
  endfunction

  function automatic void row_hit_rewrite();
    if (!row_cmd.valid) return;
    for (int i = 0; i < DEPTH; i++) begin
      if (!q_valid[i] || !row_cmd.bank_oh[entry_bank(i)]) continue;
      if (row_cmd.cmd == CMD_ACT) begin
        q_row_hit[i] = (q_addr[i].row == row_cmd.row);
      end else if (row_cmd.cmd inside {CMD_PRE, CMD_PREAB, CMD_REFPB, CMD_REFAB}) begin
        q_row_hit[i] = 1'b0;
      end
    end
  endfunction

  function automatic bit pending_hit(input int i);
    return q_valid[i] && !q_issued[i] && (q_deps[i] == 0) && q_row_hit[i];
  endfunction

  function automatic bit bank_has_entry(input int b);
    for (int i = 0; i < DEPTH; i++) begin
      if (q_valid[i] && int'(bank_index(q_addr[i].bg, q_addr[i].bank)) == b) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit urgent_rival_pair();
    for (int i = 0; i < DEPTH; i++) begin
      if (!q_valid[i] || !q_urgent[i] || q_issued[i] || q_deps[i] != 0) continue;
      for (int j = i + 1; j < DEPTH; j++) begin
        if (q_valid[j] && q_urgent[j] && !q_issued[j] && q_deps[j] == 0 &&
            q_addr[j].bg == q_addr[i].bg && q_addr[j].bank == q_addr[i].bank &&
            q_addr[j].row != q_addr[i].row) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void leave(input int idx);
    q_valid[idx] = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      q_deps[i][idx] = 1'b0;
    end
    served++;
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKER STATE
  typedef struct {
    longint     due;
    bit         write;
    dram_addr_t addr;
    bit [255:0] data;
    bit [31:0]  strb;
  } expect_col_t;

  expect_col_t             expect_col                                             [        $];
  expect_col_t             expect_data                                            [        $];

  bit                      bank_open                                              [NUM_BANKS];
  logic        [ROW_W-1:0] bank_row                                               [NUM_BANKS];
  longint                  last_act                                               [NUM_BANKS];
  longint                  last_pre                                               [NUM_BANKS];
  longint                  last_rd                                                [NUM_BANKS];
  longint                  last_wr                                                [NUM_BANKS];
  longint                  last_refpb                                             [NUM_BANKS];
  longint                  refresh_age                                            [NUM_BANKS];
  longint                  last_col_bg                                            [        4];
  longint                  act_history                                            [        $];
  longint                  last_act_any;
  longint                  last_rd_any;
  longint                  last_wr_any;
  longint                  last_refpb_any;
  int                      last_refpb_bank;
  longint                  last_preab;
  longint                  last_refab;
  longint                  last_mrw;
  longint                  last_pde;
  longint                  last_pdx;
  longint                  last_sre;
  longint                  last_srx;
  int                      power_state;  // 0 active, 1 power-down, 2 self-refresh
  longint                  last_col_cycle;
  int                      last_col_bank;

  function automatic void checker_clear();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open[b]   = 1'b0;
      bank_row[b]    = '0;
      last_act[b]    = NEVER;
      last_pre[b]    = NEVER;
      last_rd[b]     = NEVER;
      last_wr[b]     = NEVER;
      last_refpb[b]  = NEVER;
      refresh_age[b] = 0;
    end
    for (int g = 0; g < 4; g++) begin
      last_col_bg[g] = NEVER;
    end
    act_history.delete();
    expect_col.delete();
    expect_data.delete();
    last_act_any    = NEVER;
    last_rd_any     = NEVER;
    last_wr_any     = NEVER;
    last_refpb_any  = NEVER;
    last_refpb_bank = -1;
    last_preab      = NEVER;
    last_refab      = NEVER;
    last_mrw        = NEVER;
    last_pde        = NEVER;
    last_pdx        = NEVER;
    last_sre        = NEVER;
    last_srx        = NEVER;
    power_state     = 0;
    last_col_cycle  = NEVER;
    last_col_bank   = -1;
  endfunction

  function automatic void need(input string rule, input string cmd, input longint since,
                               input logic [TIMER_W-1:0] value);
    if (cycle - since < eff(value)) begin
      fail($sformatf("%s violates %s (%0d cycles, needs %0d)", cmd, rule, cycle - since, eff(value)
           ));
    end
  endfunction

  // Rules that hold from a command to every later command.
  function automatic void need_any(input string cmd, input bit is_mrw);
    need("tRFCab", cmd, last_refab, timing.t_rfcab);
    need("tXP", cmd, last_pdx, timing.t_xp);
    need("tXSR", cmd, last_srx, timing.t_xsr);
    if (!is_mrw) begin
      need("tMRD", cmd, last_mrw, timing.t_mrd);
    end
  endfunction

  function automatic void check_row_command(input phy_cmd_t command, input bit column_too);
    int    b;
    string name;
    int    in_window;
    b = int'(bank_index(command.bg, command.bank));
    name = command.cmd.name();
    if (power_state == 1 && command.cmd != CMD_PDX) begin
      fail($sformatf("%s in power-down", name));
    end
    if (power_state == 2 && command.cmd != CMD_SRX) begin
      fail($sformatf("%s in self-refresh", name));
    end
    if (column_too && !(command.cmd inside {CMD_ACT, CMD_PRE, CMD_REFPB})) begin
      fail($sformatf("%s with a column command in the same cycle", name));
    end
    need_any(name, command.cmd == CMD_MRW);
    unique case (command.cmd)
      CMD_ACT: begin
        if (bank_open[b]) fail($sformatf("ACT to open bank %0d", b));
        need("tRP", name, last_pre[b], timing.t_rp);
        need("tRP after PREAB", name, last_preab, timing.t_rp);
        need("tRFCpb", name, last_refpb[b], timing.t_rfcpb);
        need("tRRD", name, last_act_any, timing.t_rrd);
        in_window = 1;
        foreach (act_history[k]) begin
          if (cycle - act_history[k] < eff(timing.t_faw)) in_window++;
        end
        if (in_window > 4) fail($sformatf("ACT violates tFAW (%0d in window)", in_window));
        act_history.push_back(cycle);
        if (act_history.size() > 8) void'(act_history.pop_front());
        bank_open[b] = 1'b1;
        bank_row[b]  = command.row;
        last_act[b]  = cycle;
        last_act_any = cycle;
        act_count++;
      end
      CMD_PRE: begin
        if (!bank_open[b]) fail($sformatf("PRE to closed bank %0d", b));
        need("tRAS", name, last_act[b], timing.t_ras);
        need("tRTP", name, last_rd[b], timing.t_rtp);
        need("tWR", name, last_wr[b], timing.t_wr);
        bank_open[b] = 1'b0;
        last_pre[b]  = cycle;
        pre_count++;
        if (!bank_has_entry(b)) idle_pre_count++;
      end
      CMD_PREAB: begin
        for (int k = 0; k < NUM_BANKS; k++) begin
          if (bank_open[k]) begin
            need("tRAS", "PREAB", last_act[k], timing.t_ras);
            need("tRTP", "PREAB", last_rd[k], timing.t_rtp);
            need("tWR", "PREAB", last_wr[k], timing.t_wr);
          end
          bank_open[k] = 1'b0;
        end
        last_preab = cycle;
      end
      CMD_REFPB: begin
        if (bank_open[b]) fail($sformatf("REFpb to open bank %0d", b));
        need("tRP", name, last_pre[b], timing.t_rp);
        need("tRP after PREAB", name, last_preab, timing.t_rp);
        need("tRFCpb", name, last_refpb[b], timing.t_rfcpb);
        if (last_refpb_bank != b) begin
          need("tpbR2pbR", name, last_refpb_any, timing.t_pbr2pbr);
        end
        last_refpb[b]   = cycle;
        last_refpb_any  = cycle;
        last_refpb_bank = b;
        refresh_age[b]  = 0;
        refpb_count++;
        if (ref_credit < 0) pullin_count++;
      end
      CMD_REFAB: begin
        for (int k = 0; k < NUM_BANKS; k++) begin
          if (bank_open[k]) fail($sformatf("REFab with bank %0d open", k));
          refresh_age[k] = 0;
        end
        need("tRP after PREAB", name, last_preab, timing.t_rp);
        last_refab = cycle;
        refab_count++;
      end
      CMD_MRW: begin
        need("tMRW", name, last_mrw, timing.t_mrw);
        last_mrw = cycle;
      end
      CMD_PDE: begin
        last_pde = cycle;
        power_state = 1;
      end
      CMD_PDX: begin
        if (power_state != 1) fail("PDX outside power-down");
        need("tCKE", name, last_pde, timing.t_cke);
        last_pdx = cycle;
        power_state = 0;
      end
      CMD_SRE: begin
        for (int k = 0; k < NUM_BANKS; k++) begin
          if (bank_open[k]) fail($sformatf("SRE with bank %0d open", k));
        end
        last_sre = cycle;
        power_state = 2;
      end
      CMD_SRX: begin
        if (power_state != 2) fail("SRX outside self-refresh");
        need("tSR", name, last_sre, timing.t_sr);
        last_srx = cycle;
        power_state = 0;
      end
      default: fail($sformatf("row slot carries %s", name));
    endcase
  endfunction

  function automatic void check_col_command(input phy_cmd_t command);
    int          b;
    int          g;
    string       name;
    expect_col_t expected;
    b = int'(bank_index(command.bg, command.bank));
    g = int'(command.bg);
    name = command.cmd.name();
    if (power_state != 0) fail($sformatf("%s outside the active state", name));
    if (!bank_open[b]) fail($sformatf("%s to closed bank %0d", name, b));
    need_any(name, 1'b0);
    need("tRCD", name, last_act[b], timing.t_rcd);
    for (int k = 0; k < 4; k++) begin
      need((k == g) ? "tCCD_L" : "tCCD_S", name, last_col_bg[k],
           (k == g) ? timing.t_ccd_l : timing.t_ccd_s);
    end
    if (command.cmd == CMD_RD) begin
      need("tWTR", name, last_wr_any, timing.t_wtr);
      last_rd[b]  = cycle;
      last_rd_any = cycle;
    end else begin
      need("tRTW", name, last_rd_any, timing.t_rtw);
      last_wr[b]  = cycle;
      last_wr_any = cycle;
    end
    last_col_bg[g] = cycle;
    if (last_col_cycle == cycle - 1 && last_col_bank == b) begin
      same_bank_b2b++;
    end
    last_col_cycle = cycle;
    last_col_bank  = b;
    if (cycle >= measure_from && cycle < measure_to) begin
      col_in_window++;
    end

    // The command must serve the request that was picked, in its open row.
    if (expect_col.size() == 0) begin
      fail($sformatf("%s with no pick", name));
      return;
    end
    expected = expect_col.pop_front();
    if (expected.due != cycle) fail($sformatf("%s appears at the wrong cycle", name));
    if (expected.write != (command.cmd == CMD_WR) || expected.addr.bg != command.bg ||
        expected.addr.bank != command.bank || expected.addr.col != command.col) begin
      fail($sformatf("%s bank %0d col %0d does not match the picked entry", name, b, command.col));
    end
    if (bank_row[b] != expected.addr.row) begin
      fail($sformatf(
           "%s to bank %0d row %h serves a request for row %h",
           name,
           b,
           bank_row[b],
           expected.addr.row
           ));
    end
    if (command.cmd == CMD_WR) begin
      expected.due = cycle + PHY_WDATA_DELAY;
      expect_data.push_back(expected);
    end
  endfunction

  function automatic void check_phy();
    bit column;
    column = (phy_cmd[1].cmd != CMD_NOP);
    if (!(phy_cmd[1].cmd inside {CMD_NOP, CMD_RD, CMD_WR})) begin
      fail($sformatf("column slot carries %s", phy_cmd[1].cmd.name()));
    end
    if (column && (phy_cmd[0].cmd inside {CMD_ACT, CMD_PRE, CMD_REFPB}) && bank_index(
            phy_cmd[0].bg, phy_cmd[0].bank
        ) == bank_index(
            phy_cmd[1].bg, phy_cmd[1].bank
        )) begin
      fail("both slots address one bank");
    end
    if (phy_cmd[0].cmd != CMD_NOP) begin
      check_row_command(phy_cmd[0], column);
    end
    if (column) begin
      check_col_command(phy_cmd[1]);
    end
    if (expect_col.size() != 0 && expect_col[0].due < cycle) begin
      fail("a picked column command never reached the PHY");
      void'(expect_col.pop_front());
    end

    // Write data one cycle after its WR.
    if (phy_wr_valid) begin
      if (expect_data.size() == 0 || expect_data[0].due != cycle) begin
        fail("write data without a WR one cycle before");
      end else begin
        if (phy_wr_data != expect_data[0].data || phy_wr_strb != expect_data[0].strb) begin
          fail("write data does not belong to its WR");
        end
        void'(expect_data.pop_front());
      end
    end
    if (expect_data.size() != 0 && expect_data[0].due < cycle) begin
      fail("WR without write data one cycle later");
      void'(expect_data.pop_front());
    end

    // Refresh deadline, time in self-refresh not counted.
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (power_state != 2) begin
        refresh_age[b]++;
      end
      if (refresh_age[b] == longint'(REF_LIMIT_INTERVALS) * refresh_interval()) begin
        fail($sformatf("bank %0d not refreshed within %0d tREFIpb", b, REF_LIMIT_INTERVALS));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // ROW COMMAND BROADCAST AND OPEN-ROW TABLE
  // The broadcast repeats the row slot of the PHY, and the live table holds
  // every row command seen there. Without a broadcast, the bench's row-hit
  // bits must agree with the live table.
  function automatic void row_table_check();
    int b;
    b = int'(bank_index(phy_cmd[0].bg, phy_cmd[0].bank));
    if ((row_cmd.valid != (phy_cmd[0].cmd != CMD_NOP)) ||
        (row_cmd.valid && (row_cmd.cmd != phy_cmd[0].cmd))) begin
      fail($sformatf(
           "row broadcast %s (valid %b) with %s on the PHY",
           row_cmd.cmd.name(),
           row_cmd.valid,
           phy_cmd[0].cmd.name()
           ));
    end else if (row_cmd.valid) begin
      if ((row_cmd.cmd inside {CMD_ACT, CMD_PRE, CMD_REFPB}) &&
          (row_cmd.bank_oh != (NUM_BANKS'(1) << b))) begin
        fail($sformatf(
             "%s broadcast to banks %b, bank %0d on the PHY", row_cmd.cmd.name(), row_cmd.bank_oh, b
             ));
      end
      if ((row_cmd.cmd inside {CMD_PREAB, CMD_REFAB}) && (row_cmd.bank_oh != '1)) begin
        fail($sformatf("%s broadcast to banks %b", row_cmd.cmd.name(), row_cmd.bank_oh));
      end
      if ((row_cmd.cmd == CMD_ACT) && (row_cmd.row != phy_cmd[0].row)) begin
        fail($sformatf("ACT broadcast row %h, row %h on the PHY", row_cmd.row, phy_cmd[0].row));
      end
    end

    for (int k = 0; k < NUM_BANKS; k++) begin
      if ((bank_open_live[k] != bank_open[k]) ||
          (bank_open[k] && (bank_row_live[k] != bank_row[k]))) begin
        fail($sformatf(
             "open-row table bank %0d open %b row %h, PHY commands give %b row %h",
             k,
             bank_open_live[k],
             bank_row_live[k],
             bank_open[k],
             bank_row[k]
             ));
        break;
      end
    end

    if (!row_cmd.valid) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (q_valid[i] && (q_row_hit[i] != table_hit(q_addr[i]))) begin
          fail($sformatf(
               "bench row-hit bit of entry %0d is %b against the live table", i, q_row_hit[i]));
          break;
        end
      end
    end
  endfunction

  // ADMISSION IN THE PICK CYCLE OF A ROW COMMAND
  // The PHY shows last cycle's pick, so it is matched against last cycle's
  // admissions. After an ACT, such an entry must be served from that ACT.
  function automatic void same_cycle_watch();
    int b;
    if (phy_cmd[0].cmd == CMD_NOP) return;
    b = int'(bank_index(phy_cmd[0].bg, phy_cmd[0].bank));
    if (phy_cmd[0].cmd == CMD_ACT) begin
      for (int k = act_watch.size() - 1; k >= 0; k--) begin
        if (act_watch[k].bank == b) begin
          fail($sformatf(
               "entry %0d admitted with the ACT of bank %0d waits for another ACT",
               act_watch[k].idx,
               b
               ));
          act_watch.delete(k);
        end
      end
    end
    foreach (admitted_last[k]) begin
      if (admitted_last[k].bank != b) continue;
      if ((phy_cmd[0].cmd == CMD_ACT) && (phy_cmd[0].row == admitted_last[k].row)) begin
        act_same_cycle++;
        if (test_name == "admit_act") act_watch.push_back(admitted_last[k]);
      end else if ((phy_cmd[0].cmd == CMD_PRE) && (bank_row[b] == admitted_last[k].row)) begin
        pre_same_cycle++;
        if (test_name == "admit_pre") pre_watch.push_back(admitted_last[k]);
      end
    end
  endfunction

  function automatic void watch_served(input int i);
    for (int k = act_watch.size() - 1; k >= 0; k--) begin
      if (act_watch[k].idx == i && act_watch[k].stamp == q_stamp[i]) begin
        act_watch.delete(k);
        act_watch_served++;
      end
    end
    for (int k = pre_watch.size() - 1; k >= 0; k--) begin
      if (pre_watch[k].idx == i && pre_watch[k].stamp == q_stamp[i]) begin
        pre_watch.delete(k);
        pre_watch_served++;
      end
    end
  endfunction

  // SUCCESSIVE WINNERS OF ONE BANK
  // Stage one offers each bank's oldest and second-oldest pending hit. Two
  // column commands to one bank on consecutive cycles take the first, then
  // the second, of the hits pending in the first of the two cycles.
  int     winner_bank;
  longint winner_cycle;
  int     winner_second;
  longint winner_pairs;

  function automatic void winner_watch(input int i);
    int b;
    int first;
    int second;
    b = entry_bank(i);
    first = -1;
    second = -1;
    for (int k = 0; k < DEPTH; k++) begin
      if (!pending_hit(k) || entry_bank(k) != b) continue;
      if (first < 0 || q_stamp[k] < q_stamp[first]) begin
        second = first;
        first  = k;
      end else if (second < 0 || q_stamp[k] < q_stamp[second]) begin
        second = k;
      end
    end
    if (winner_cycle == cycle - 1 && winner_bank == b) begin
      if (i != winner_second) begin
        fail($sformatf(
             "second column command in a row to bank %0d takes entry %0d, not hit %0d",
             b,
             i,
             winner_second
             ));
      end else begin
        winner_pairs++;
      end
    end else if (i != first) begin
      fail($sformatf(
           "column command to bank %0d takes entry %0d, not its oldest hit %0d", b, i, first));
    end
    winner_bank   = b;
    winner_cycle  = cycle;
    winner_second = second;
  endfunction

  // ALL-BANK COMMANDS WITH WORK QUEUED
  longint inj_accept_cycle;
  longint preab_by_refresh;
  longint preab_injected;
  longint refab_by_refresh;
  longint refab_injected;

  function automatic void allbank_watch();
    bit injected;
    bit hits;
    bit waiting;
    if (!(phy_cmd[0].cmd inside {CMD_PREAB, CMD_REFAB})) return;
    injected = (inj_accept_cycle == cycle - 1);
    hits = 1'b0;
    waiting = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      hits |= pending_hit(i);
      waiting |= q_valid[i] && !q_issued[i];
    end
    if (phy_cmd[0].cmd == CMD_PREAB && hits) begin
      if (injected) preab_injected++;
      else preab_by_refresh++;
    end
    if (phy_cmd[0].cmd == CMD_REFAB && waiting) begin
      if (injected) refab_injected++;
      else refab_by_refresh++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // REFRESH AT RESET RELEASE
  // Nothing precedes a REFpb right after reset. The refresh inputs are
  // registered at the scheduler's boundary, so the REFpb is picked in the
  // second cycle out of reset and reaches the PHY one cycle later through the
  // command register.
  bit          in_reset;
  longint      release_cycle;  // first checker cycle with reset released
  int          release_bank;
  int unsigned release_refpbs;

  function automatic void release_check();
    int b;
    if (!ref_at_release || release_cycle == NEVER) return;
    if (cycle == release_cycle + 1 && !ref_done) begin
      fail("no REFpb picked in the second cycle after reset");
    end
    if (cycle == release_cycle + 2) begin
      b = int'(bank_index(phy_cmd[0].bg, phy_cmd[0].bank));
      if (phy_cmd[0].cmd != CMD_REFPB || b != release_bank) begin
        fail($sformatf(
             "row slot carries %s to bank %0d, not REFpb to bank %0d, after reset",
             phy_cmd[0].cmd.name(),
             b,
             release_bank
             ));
      end else begin
        release_refpbs++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // PREPARE ROUNDS
  localparam int unsigned PREPARE_ROUNDS = 5;
  localparam int unsigned PREPARE_READS = 24;
  localparam int unsigned PREPARE_WRITES = 4;

  int          prepare_read_bank;
  int          prepare_write_bank;
  longint      prepare_act;  // first ACT to the write bank
  longint      prepare_last_rd;  // last RD to the read bank
  longint      prepare_first_wr;
  int unsigned prepare_rounds_done;

  function automatic void prepare_watch();
    int row_bank;
    int col_bank;
    if (prepare_write_bank < 0) return;
    row_bank = int'(bank_index(phy_cmd[0].bg, phy_cmd[0].bank));
    col_bank = int'(bank_index(phy_cmd[1].bg, phy_cmd[1].bank));
    if (phy_cmd[0].cmd == CMD_ACT && row_bank == prepare_write_bank && prepare_act == NEVER) begin
      prepare_act = cycle;
    end
    if (phy_cmd[1].cmd == CMD_RD && col_bank == prepare_read_bank) begin
      prepare_last_rd = cycle;
    end
    if (phy_cmd[1].cmd == CMD_WR && col_bank == prepare_write_bank &&
        prepare_first_wr == NEVER) begin
      prepare_first_wr = cycle;
    end
  endfunction

  function automatic dram_addr_t bank_address(input int b, input logic [ROW_W-1:0] row,
                                              input int col);
    return '{row: row, bank: BA_W'(b), bg: BG_W'(b >> BA_W), col: COL_W'(col)};
  endfunction

  // Reads to one closed bank and writes to a second closed bank, with write
  // count and age far below the turn rules, so the channel stays in the read
  // phase until the last RD is picked. The write bank must be opened inside
  // that phase. Banks next in the refresh order are skipped, so a REFpb and
  // its tRFCpb do not land on the two banks.
  task automatic prepare_rounds();
    bit                   used      [NUM_BANKS];
    int                   candidates[        $];
    request_t             request;
    longint               start;
    logic     [ROW_W-1:0] read_row;
    logic     [ROW_W-1:0] write_row;

    foreach (used[b]) used[b] = 1'b0;
    wait (cycle >= 500);
    for (int round = 0; round < PREPARE_ROUNDS; round++) begin
      candidates = {};
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!used[b] && ((b - ref_next_bank + NUM_BANKS) % NUM_BANKS) >= 4) candidates.push_back(b);
      end
      if (candidates.size() < 2) begin
        fail("no fresh bank pair left for a prepare round");
        break;
      end
      candidates.shuffle();
      used[candidates[0]] = 1'b1;
      used[candidates[1]] = 1'b1;
      read_row = ROW_W'($urandom);
      write_row = ROW_W'($urandom);

      prepare_read_bank = candidates[0];
      prepare_write_bank = candidates[1];
      prepare_act = NEVER;
      prepare_last_rd = NEVER;
      prepare_first_wr = NEVER;

      // One read opens its bank before the writes arrive.
      for (int k = 0; k < PREPARE_READS; k++) begin
        request = '{
            write: 1'b0,
            port: k % MAX_PORTS,
            addr: bank_address(prepare_read_bank, read_row, k),
            deadline: -1
        };
        pending_requests.push_back(request);
        if (k == 0) begin
          for (int w = 0; w < PREPARE_WRITES; w++) begin
            request = '{
                write: 1'b1,
                port: w % MAX_PORTS,
                addr: bank_address(prepare_write_bank, write_row, w),
                deadline: -1
            };
            pending_requests.push_back(request);
          end
        end
      end

      start = cycle;
      wait ((pending_requests.size() == 0 && served == admitted) || cycle > start + watchdog);
      repeat (20) @(posedge clk);

      $display(
          "prepare round %0d: read bank %0d, write bank %0d, ACT %0d, last RD %0d, first WR %0d",
          round, prepare_read_bank, prepare_write_bank, prepare_act, prepare_last_rd,
          prepare_first_wr);
      if (prepare_act == NEVER || prepare_last_rd == NEVER || prepare_first_wr == NEVER) begin
        fail($sformatf("prepare round %0d did not complete", round));
      end else if (prepare_act > prepare_last_rd) begin
        fail($sformatf(
             "write bank %0d opened at %0d, after the last read at %0d",
             prepare_write_bank,
             prepare_act,
             prepare_last_rd
             ));
      end else begin
        prepare_rounds_done++;
      end
      prepare_write_bank = -1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // ADMISSION WITH AN IDLE CLOSE
  // A read opens a row, and after a delay that grows from round to round a
  // second read to that row arrives, alone in its bank. One of the delays
  // puts its admission in the pick cycle of the idle-close PRE. Every second
  // read must be served on its own, since nothing else will open its bank.
  localparam int unsigned PRE_ROUNDS = 40;
  localparam int unsigned PRE_BOUND = 300;

  task automatic admit_pre_rounds();
    request_t             request;
    longint               start;
    int                   b;
    logic     [ROW_W-1:0] row;

    wait (cycle >= 200);
    for (int round = 0; round < PRE_ROUNDS; round++) begin
      b = (round % 2 == 0) ? 2 : 13;
      row = ROW_W'(16'h0200 + round);
      request = '{write: 1'b0, port: 0, addr: bank_address(b, row, 0), deadline: -1};
      pending_requests.push_back(request);
      start = cycle;
      wait (last_rd[b] >= start || cycle > start + watchdog);
      repeat ((round / 2) % 20) @(posedge clk);

      request.addr.col = COL_W'(1);
      pending_requests.push_back(request);
      start = cycle;
      wait ((pending_requests.size() == 0 && served == admitted) || cycle > start + PRE_BOUND);
      if (served != admitted) begin
        fail($sformatf(
             "round %0d: read to bank %0d not served within %0d cycles", round, b, PRE_BOUND));
        wait ((pending_requests.size() == 0 && served == admitted) || cycle > start + watchdog);
      end
      repeat (20) @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // ACT TO FIRST HIT
  // The row-hit bit of a waiting entry is rewritten in the cycle after its
  // ACT and reaches stage two one cycle later, so the first RD can reach the
  // PHY three cycles after the ACT. That is one cycle over a tRCD of two
  // cycles and nothing from three cycles up, so the gap accepted is the
  // larger of tRCD and three.
  localparam int unsigned RCD_ROUNDS = 16;
  localparam int unsigned RCD_PIPELINE = 3;

  int                      rcd_bank;  // -1 outside a round
  logic        [ROW_W-1:0] rcd_row;
  longint                  rcd_act;
  longint                  rcd_col;
  longint                  rcd_worst;
  int unsigned             rcd_rounds_done;

  function automatic void rcd_watch();
    if (rcd_bank < 0) return;
    if ((phy_cmd[0].cmd == CMD_ACT) && (int'(bank_index(
            phy_cmd[0].bg, phy_cmd[0].bank
        )) == rcd_bank) && (phy_cmd[0].row == rcd_row)) begin
      rcd_act = cycle;
      rcd_col = NEVER;
    end
    if ((phy_cmd[1].cmd == CMD_RD) && (int'(bank_index(
            phy_cmd[1].bg, phy_cmd[1].bank
        )) == rcd_bank) && (rcd_act != NEVER) && (rcd_col == NEVER)) begin
      rcd_col = cycle;
    end
  endfunction

  task automatic act_rcd_rounds();
    request_t request;
    longint   start;
    longint   accepted;

    accepted = (eff(timing.t_rcd) > RCD_PIPELINE) ? eff(timing.t_rcd) : RCD_PIPELINE;
    wait (cycle >= 200);
    for (int round = 0; round < RCD_ROUNDS; round++) begin
      rcd_bank = (round * 7) % NUM_BANKS;
      rcd_row  = ROW_W'($urandom);
      rcd_act  = NEVER;
      rcd_col  = NEVER;
      for (int k = 0; k < 2; k++) begin
        request = '{
            write: 1'b0,
            port: k,
            addr: bank_address(rcd_bank, rcd_row, 2 * round + k),
            deadline: -1
        };
        pending_requests.push_back(request);
      end

      start = cycle;
      wait ((pending_requests.size() == 0 && served == admitted) || cycle > start + watchdog);
      repeat (5) @(posedge clk);

      $display("ACT round %0d: bank %0d, ACT at %0d, first RD at %0d", round, rcd_bank, rcd_act,
               rcd_col);
      if (rcd_act == NEVER || rcd_col == NEVER) begin
        fail($sformatf("ACT round %0d did not complete", round));
      end else begin
        if (rcd_col - rcd_act > rcd_worst) rcd_worst = rcd_col - rcd_act;
        if (rcd_col - rcd_act > accepted) begin
          fail($sformatf(
               "first RD %0d cycles after its ACT, tRCD %0d allows %0d",
               rcd_col - rcd_act,
               eff(
                   timing.t_rcd
               ),
               accepted
               ));
        end else begin
          rcd_rounds_done++;
        end
      end
    end
    rcd_bank = -1;
    $display("ACT to first RD at most %0d cycles, %0d accepted with tRCD %0d", rcd_worst, accepted,
             eff(timing.t_rcd));
  endtask

  // ---------------------------------------------------------------------------
  // READ BEHIND WRITES OF ITS BANK
  // Bank 5 is open on a row and holds two writes to it when a read to the
  // same row arrives. Row misses to bank 9 stay queued throughout, so the
  // channel keeps to the read phase far below the high watermark. The read
  // must overtake the writes within a few cycles.
  localparam int unsigned C2_ROUNDS = 8;
  localparam int unsigned C2_BANK = 5;
  localparam int unsigned C2_OTHER_BANK = 9;
  localparam int unsigned C2_BOUND = 8;  // read admission to its RD on the PHY

  bit                      c2_background;
  logic        [ROW_W-1:0] c2_row;
  int                      c2_read_col;  // -1 outside a round
  longint                  c2_read_admitted;
  bit                      c2_reached;
  longint                  c2_read_cycle;
  longint                  c2_write_cycle;
  int unsigned             c2_rounds_done;

  function automatic void c2_watch();
    if (c2_read_col < 0 || int'(bank_index(phy_cmd[1].bg, phy_cmd[1].bank)) != C2_BANK) return;
    if ((phy_cmd[1].cmd == CMD_RD) && (int'(phy_cmd[1].col) == c2_read_col) &&
        (c2_read_cycle == NEVER)) begin
      c2_read_cycle = cycle;
    end
    if ((phy_cmd[1].cmd == CMD_WR) && (c2_write_cycle == NEVER)) begin
      c2_write_cycle = cycle;
    end
  endfunction

  // Called at the read's admission.
  function automatic void c2_admitted();
    int writes;
    writes = 0;
    for (int i = 0; i < DEPTH; i++) begin
      if (q_valid[i] && q_write[i] && entry_bank(i) == C2_BANK) writes++;
    end
    c2_read_admitted = cycle;
    c2_reached = (writes == 2) && bank_open[C2_BANK] && (bank_row[C2_BANK] == c2_row);
  endfunction

  function automatic int reads_waiting(input int b);
    int count;
    count = 0;
    for (int i = 0; i < DEPTH; i++) begin
      if (q_valid[i] && !q_write[i] && !q_issued[i] && entry_bank(i) == b) count++;
    end
    foreach (pending_requests[k]) begin
      if (int'(bank_index(pending_requests[k].addr.bg, pending_requests[k].addr.bank)) == b) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic c2_background_reads();
    request_t request;
    int       row_select;
    row_select = 0;
    while (c2_background) begin
      if (reads_waiting(C2_OTHER_BANK) < 3) begin
        request = '{
            write: 1'b0,
            port: 1,
            addr:
            bank_address
            (
                C2_OTHER_BANK, ROW_W'(16'h0900 + row_select), $urandom_range(0, 63)
            ),
            deadline: -1
        };
        pending_requests.push_back(request);
        row_select ^= 1;
      end
      @(posedge clk);
    end
  endtask

  task automatic dir_c2_rounds();
    request_t request;
    longint   start;

    wait (cycle >= 200);
    c2_row = ROW_W'($urandom);
    for (int round = 0; round < C2_ROUNDS; round++) begin
      // Bank 5 stays clear of refresh for the round.
      wait (((C2_BANK - ref_next_bank + NUM_BANKS) % NUM_BANKS) >= 8);

      // Open the row
      if (!(bank_open[C2_BANK] && bank_row[C2_BANK] == c2_row)) begin
        request = '{
            write: 1'b0,
            port: 0,
            addr: bank_address(C2_BANK, c2_row, 63),
            deadline: -1
        };
        pending_requests.push_back(request);
        start = cycle;
        wait ((pending_requests.size() == 0 && served == admitted) || cycle > start + watchdog);
      end

      // Reads to bank 9, then two writes and a read to bank 5
      c2_background = 1'b1;
      fork
        c2_background_reads();
      join_none
      repeat (40) @(posedge clk);
      c2_read_col      = 32 + round;
      c2_read_admitted = NEVER;
      c2_reached       = 1'b0;
      c2_read_cycle    = NEVER;
      c2_write_cycle   = NEVER;
      for (int k = 0; k < 2; k++) begin
        request = '{
            write: 1'b1,
            port: 2,
            addr: bank_address(C2_BANK, c2_row, 2 * round + k),
            deadline: -1
        };
        pending_requests.push_back(request);
      end
      request = '{
          write: 1'b0,
          port: 3,
          addr: bank_address(C2_BANK, c2_row, c2_read_col),
          deadline: -1
      };
      pending_requests.push_back(request);

      start = cycle;
      wait (c2_read_cycle != NEVER || cycle > start + 2000);
      c2_background = 1'b0;
      wait ((pending_requests.size() == 0 && served == admitted) || cycle > start + watchdog);
      repeat (5) @(posedge clk);

      $display("read round %0d: read admitted at %0d, RD at %0d, first WR at %0d", round,
               c2_read_admitted, c2_read_cycle, c2_write_cycle);
      if (!c2_reached) begin
        fail($sformatf("round %0d: the read did not meet two queued writes to its open row", round
             ));
      end else if (c2_read_cycle == NEVER || c2_read_cycle - c2_read_admitted > C2_BOUND) begin
        fail($sformatf(
             "round %0d: read not served within %0d cycles in the read phase", round, C2_BOUND));
      end else if (c2_write_cycle != NEVER && c2_write_cycle < c2_read_cycle) begin
        fail($sformatf("round %0d: the read waited for the writes of its bank", round));
      end else begin
        c2_rounds_done++;
      end
      c2_read_col = -1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // DRAINS UNDER URGENT READS
  // The write run picked before the first RD of a round, the RDs of the
  // reads urgent at the turn and the WR that follows them are watched at the
  // pick. A read counts as urgent at the turn when it was urgent and free to
  // issue three cycles before the last WR of the run, because the turn comes
  // at or after that WR and urgency is never lost.
  localparam int unsigned DRAIN_ROUNDS = 4;
  localparam int unsigned DRAIN_BANKS[4] = '{2, 6, 10, 14};
  localparam int unsigned DRAIN_TURN_LAG = 16;  // turn of the limit to the first RD, at most
  localparam int unsigned DRAIN_WRITES = 16;
  localparam int unsigned DRAIN_HISTORY = 4;

  typedef struct {
    int     idx;
    longint stamp;
  } queued_t;

  bit          drain_active;  // a directed round is open
  longint      drain_release;
  longint      drain_first_rd;
  bit          drain_after_rd;  // RDs picked since the last write run
  int unsigned drain_wr_run;  // WRs picked since the last RD
  int unsigned drain_wr_before_rd;
  int unsigned drain_rounds_done;
  int unsigned drain_turns;  // write runs ended by an RD
  int unsigned drain_turn_checks;  // turn sets served before the next WR
  queued_t     drain_turn_set                                            [            $];
  queued_t     drain_history                                             [DRAIN_HISTORY] [$];

  function automatic void drain_clear();
    drain_active       = 1'b0;
    drain_release      = NEVER;
    drain_first_rd     = NEVER;
    drain_after_rd     = 1'b0;
    drain_wr_run       = 0;
    drain_wr_before_rd = 0;
    drain_rounds_done  = 0;
    drain_turns        = 0;
    drain_turn_checks  = 0;
    drain_turn_set.delete();
    for (int k = 0; k < DRAIN_HISTORY; k++) drain_history[k].delete();
  endfunction

  function automatic bit drain_test();
    return test_name inside {"drain_d1", "drain_d2", "drain_d3"};
  endfunction

  // Called before the queue step, so the queue model holds the state that
  // the pick of this cycle saw.
  function automatic void drain_watch();
    int i;
    if (!drain_test()) return;

    // Urgent reads free to issue, by cycle
    for (int k = DRAIN_HISTORY - 1; k > 0; k--) drain_history[k] = drain_history[k-1];
    drain_history[0].delete();
    for (int k = 0; k < DEPTH; k++) begin
      if (q_valid[k] && !q_write[k] && !q_issued[k] && q_deps[k] == 0 && q_urgent[k]) begin
        drain_history[0].push_back('{idx: k, stamp: q_stamp[k]});
      end
    end

    if (!col_valid) return;
    i = int'(col_idx);
    if (q_write[i]) begin
      // Every read urgent at the last turn must have gone by now.
      if (drain_after_rd) begin
        foreach (drain_turn_set[k]) begin
          int j;
          j = drain_turn_set[k].idx;
          if (q_valid[j] && q_stamp[j] == drain_turn_set[k].stamp && !q_issued[j]) begin
            fail($sformatf("WR picked while entry %0d, urgent at the turn, still waits", j));
          end
        end
        if (drain_turn_set.size() != 0) drain_turn_checks++;
        drain_after_rd = 1'b0;
      end
      drain_wr_run++;
      drain_turn_set = drain_history[DRAIN_HISTORY-1];
    end else begin
      if (drain_wr_run != 0) begin
        drain_turns++;
        drain_after_rd = 1'b1;
      end
      if (drain_active && drain_first_rd == NEVER) begin
        drain_first_rd     = cycle;
        drain_wr_before_rd = drain_wr_run;
      end
      drain_wr_run = 0;
    end
  endfunction

  // Writes are queued under a hold on the queue until the high watermark,
  // and the hold ends with them. Urgent reads follow.
  task automatic drain_fill(input bit one_bank);
    request_t request;
    longint   start;
    wait ((pending_requests.size() == 0 && served == admitted) || cycle > watchdog);
    repeat (20) @(posedge clk);
    hold_model = 1'b1;
    for (int k = 0; k < DRAIN_WRITES; k++) begin
      int b;
      logic [ROW_W-1:0] row;
      b = one_bank ? DRAIN_BANKS[0] : DRAIN_BANKS[k%4];
      row = one_bank ? ROW_W'(16'h0400 + (k % 8)) : ROW_W'(16'h0100 + b);
      request = '{write: 1'b1, port: 2, addr: bank_address(b, row, k), deadline: -1};
      pending_requests.push_back(request);
    end
    start = cycle;
    wait (int'(write_count) >= int'(cfg.wr_high) || cycle > start + watchdog);
    hold_model = 1'b0;
    drain_release = cycle;
    drain_first_rd = NEVER;
    drain_wr_run = 0;
    drain_turn_set.delete();
    drain_after_rd = 1'b0;
    drain_active   = 1'b1;
    for (int k = 0; k < 4; k++) begin
      int b;
      b = one_bank ? DRAIN_BANKS[k] + 1 : DRAIN_BANKS[k];
      request = '{
          write: 1'b0,
          port: 0,
          addr: bank_address(b, ROW_W'(16'h0200 + b), 40 + k),
          deadline: 0
      };
      pending_requests.push_back(request);
    end
  endtask

  // D1: writes and urgent reads share four banks on different rows. The
  // drain must reach its minimum of writes, and the four reads must then go
  // before the next WR.
  task automatic drain_d1_rounds();
    longint start;
    wait (cycle >= 200);
    for (int round = 0; round < DRAIN_ROUNDS; round++) begin
      drain_fill(1'b0);
      start = cycle;
      wait ((pending_requests.size() == 0 && served == admitted) || cycle > start + watchdog);
      drain_active = 1'b0;
      $display("D1 round %0d: %0d WRs before the first RD at %0d, hold released at %0d", round,
               drain_wr_before_rd, drain_first_rd, drain_release);
      if (drain_first_rd == NEVER) begin
        fail($sformatf("D1 round %0d: no RD", round));
      end else if (drain_wr_before_rd < int'(cfg.drain_min)) begin
        fail($sformatf(
             "D1 round %0d: drain ended after %0d WRs, minimum %0d",
             round,
             drain_wr_before_rd,
             cfg.drain_min
             ));
      end else if (drain_wr_before_rd >= DRAIN_WRITES) begin
        fail($sformatf("D1 round %0d: urgent reads waited for every write", round));
      end else begin
        drain_rounds_done++;
      end
    end
  endtask

  // D3: sixteen writes to eight rows of one bank, urgent reads to other
  // banks. The minimum is out of reach, and the cycle limit must end the
  // drain.
  task automatic drain_d3_rounds();
    longint start;
    wait (cycle >= 200);
    for (int round = 0; round < DRAIN_ROUNDS; round++) begin
      drain_fill(1'b1);
      start = cycle;
      wait ((pending_requests.size() == 0 && served == admitted) || cycle > start + watchdog);
      drain_active = 1'b0;
      $display("D3 round %0d: %0d WRs before the first RD, %0d cycles from the hold release",
               round, drain_wr_before_rd, drain_first_rd - drain_release);
      if (drain_first_rd == NEVER) begin
        fail($sformatf("D3 round %0d: no RD", round));
      end else if (drain_wr_before_rd == 0) begin
        fail($sformatf("D3 round %0d: reads went ahead of the drain", round));
      end else if (drain_wr_before_rd >= int'(cfg.drain_min)) begin
        fail($sformatf("D3 round %0d: the minimum ended the drain, not the cycle limit", round));
      end else if (drain_first_rd - drain_release > longint'(cfg.drain_cycles) + DRAIN_TURN_LAG)
          begin
        fail($sformatf(
             "D3 round %0d: first RD %0d cycles after the drain began, limit %0d",
             round,
             drain_first_rd - drain_release,
             cfg.drain_cycles
             ));
      end else begin
        drain_rounds_done++;
      end
    end
  endtask

  // D2: writes stay at the high watermark and urgent reads keep coming.
  // Reads urgent at each turn must go before the next WR, checked at the
  // pick, and both directions must keep moving.
  bit drain_d2_on;

  task automatic drain_d2_source();
    request_t request;
    int       writes_owed;
    int       reads_owed;
    while (drain_d2_on) begin
      writes_owed = 0;
      reads_owed  = 0;
      foreach (pending_requests[k]) begin
        if (pending_requests[k].write) writes_owed++;
        else reads_owed++;
      end
      if (int'(write_count) + writes_owed < int'(cfg.wr_high) + 2) begin
        request = '{
            write: 1'b1,
            port: 2,
            addr:
            bank_address
            (
                $urandom_range(0, 15), ROW_W'($urandom_range(0, 3)), $urandom_range(0, 63)
            ),
            deadline: -1
        };
        pending_requests.push_back(request);
      end
      if (reads_owed < 2) begin
        request = '{
            write: 1'b0,
            port: 0,
            addr:
            bank_address
            (
                $urandom_range(0, 15), ROW_W'($urandom_range(4, 7)), $urandom_range(0, 63)
            ),
            deadline: 0
        };
        pending_requests.push_back(request);
      end
      @(posedge clk);
    end
  endtask

  task automatic drain_d2_rounds();
    wait (cycle >= 200);
    drain_d2_on = 1'b1;
    fork
      drain_d2_source();
    join_none
    wait (cycle >= run_cycles - 100);
    drain_d2_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // REAL-TIME READS BEYOND THE QUEUE SPACE
  // Writes to rows of one bank keep the queue at the high watermark, so the
  // channel drains until urgent reads end a drain at the cycle limit. A
  // real-time port is emulated with at most RT_HELD reads in the queue, and
  // the rest of its burst waits outside with rt_wait raised. Every read of
  // the port that is queued at a turn, or admitted after it while the port
  // kept asking and within RT_MARGIN cycles short of the drain cycle limit,
  // must be issued before the next drain starts. The drain flag and the turn
  // are read inside the scheduler. In the streaming phase the port never
  // runs out of requests, and the next drain must still start within
  // RT_DRAIN_LAG cycles past the cycle limit from each turn.
  localparam int unsigned RT_HELD = 4;
  localparam int unsigned RT_BURST = 12;
  localparam int unsigned RT_ROUNDS = 6;
  localparam int unsigned RT_PORT_ID = 2;
  localparam int unsigned RT_MARGIN = 4;  // turn-to-entry lag of the scheduler, with slack
  localparam int unsigned RT_DRAIN_LAG = 48;
  localparam int unsigned RT_STREAM_CYCLES = 2000;
  localparam int unsigned RT_WRITE_BANK = 2;

  bit          rt_active;  // writer and port running
  bit          rt_stream;  // the port never runs out
  int unsigned rt_backlog;  // requests not yet offered to the queue
  int unsigned rt_serial;
  longint      rt_turn;
  bit          rt_asking;  // the port has asked since the last turn, one idle cycle allowed
  bit          rt_idle_last;
  bit          rt_drain_last;
  bit          rt_joined;  // a read admitted after the last turn is owed
  queued_t     rt_owed                                                                      [$];
  int unsigned rt_joined_drains;  // drains after a turn that reads joined
  int unsigned rt_stream_turns;
  longint      rt_gap_worst;  // turn to next drain start

  function automatic void rt_clear();
    rt_active        = 1'b0;
    rt_stream        = 1'b0;
    rt_backlog       = 0;
    rt_serial        = 0;
    rt_turn          = NEVER;
    rt_asking        = 1'b0;
    rt_idle_last     = 1'b1;
    rt_drain_last    = 1'b0;
    rt_joined        = 1'b0;
    rt_joined_drains = 0;
    rt_stream_turns  = 0;
    rt_gap_worst     = 0;
    rt_owed.delete();
  endfunction

  function automatic int unsigned rt_offered();
    int unsigned count;
    count = 0;
    foreach (pending_requests[k]) count += (pending_requests[k].port == RT_PORT_ID);
    return count;
  endfunction

  function automatic bit rt_waits();
    return rt_stream || rt_backlog != 0 || rt_offered() != 0;
  endfunction

  // Called before the queue step, like drain_watch.
  function automatic void rt_watch();
    if (test_name != "drain_rt") return;

    if (u_dut.dir_turn) begin
      rt_turn   = cycle;
      rt_asking = rt_wait;
      rt_joined = 1'b0;
      rt_owed.delete();
      for (int i = 0; i < DEPTH; i++) begin
        if (q_valid[i] && !q_write[i] && !q_issued[i] && q_port[i] == RT_PORT_ID) begin
          rt_owed.push_back('{idx: i, stamp: q_stamp[i]});
        end
      end
    end else begin
      if (!rt_wait && rt_idle_last) rt_asking = 1'b0;
      // Admitted at the last step, seen by the scheduler in this cycle
      foreach (admitted_last[k]) begin
        int i;
        i = admitted_last[k].idx;
        if (rt_asking && q_valid[i] && q_stamp[i] == admitted_last[k].stamp &&
            !q_write[i] && q_port[i] == RT_PORT_ID &&
            cycle + RT_MARGIN <= rt_turn + longint'(cfg.drain_cycles)) begin
          rt_owed.push_back('{idx: i, stamp: q_stamp[i]});
          rt_joined = 1'b1;
        end
      end
    end
    rt_idle_last = !rt_wait;

    if (u_dut.dir_drain && !rt_drain_last && rt_turn != NEVER) begin
      foreach (rt_owed[k]) begin
        int i;
        i = rt_owed[k].idx;
        if (q_valid[i] && q_stamp[i] == rt_owed[k].stamp && !q_issued[i]) begin
          fail($sformatf(
               "drain started %0d cycles after the turn while real-time entry %0d still waits",
               cycle - rt_turn,
               i
               ));
        end
      end
      if (rt_joined && !rt_stream) rt_joined_drains++;
      if (rt_stream) begin
        rt_stream_turns++;
        if (cycle - rt_turn > rt_gap_worst) rt_gap_worst = cycle - rt_turn;
      end
      rt_owed.delete();
      rt_turn = NEVER;
    end else if (rt_stream && rt_turn != NEVER &&
                 cycle - rt_turn > longint'(cfg.drain_cycles) + RT_DRAIN_LAG) begin
      fail($sformatf(
           "streaming port held the next drain over %0d cycles after the turn", cycle - rt_turn));
      rt_turn = NEVER;
    end
    rt_drain_last = u_dut.dir_drain;
  endfunction

  // Keeps the writes at the high watermark and offers the port's reads,
  // before the queue step of each cycle.
  function automatic void rt_step();
    request_t request;
    int       writes_owed;
    int       held;
    if (!rt_active) return;
    writes_owed = 0;
    foreach (pending_requests[k]) writes_owed += pending_requests[k].write;
    if (int'(write_count) + writes_owed < int'(cfg.wr_high) + 2) begin
      request = '{
          write: 1'b1,
          port: 0,
          addr:
          bank_address
          (
              RT_WRITE_BANK, ROW_W'(16'h0400 + $urandom_range(0, 7)), $urandom_range(0, 63)
          ),
          deadline: -1
      };
      pending_requests.push_back(request);
    end
    held = int'(rt_offered());
    for (int i = 0; i < DEPTH; i++) held += q_valid[i] && !q_write[i] && q_port[i] == RT_PORT_ID;
    if (held < RT_HELD && (rt_stream || rt_backlog != 0)) begin
      int b;
      b = 3 + 4 * int'(rt_serial % 4);
      request = '{
          write: 1'b0,
          port: RT_PORT_ID,
          addr: bank_address(b, ROW_W'(16'h0200 + b), int'(rt_serial / 4) % 64),
          deadline: 0
      };
      pending_requests.push_back(request);
      rt_serial++;
      if (!rt_stream) rt_backlog--;
    end
  endfunction

  function automatic bit rt_queued();
    for (int i = 0; i < DEPTH; i++) begin
      if (q_valid[i] && q_port[i] == RT_PORT_ID) return 1'b1;
    end
    return rt_offered() != 0;
  endfunction

  task automatic drain_rt_rounds();
    longint start;
    wait (cycle >= 200);
    rt_active = 1'b1;
    wait (cycle >= 600);
    for (int round = 0; round < RT_ROUNDS; round++) begin
      repeat ($urandom_range(0, 60)) @(posedge clk);
      rt_backlog = RT_BURST;
      start = cycle;
      // Polled, because a function in a wait condition is evaluated once
      while (!((rt_backlog == 0 && !rt_queued()) || cycle > start + watchdog)) @(posedge clk);
      repeat (200) @(posedge clk);
    end
    rt_stream = 1'b1;
    start = cycle;
    wait (cycle >= start + RT_STREAM_CYCLES);
    rt_stream = 1'b0;
    start = cycle;
    while (!(!rt_queued() || cycle > start + watchdog)) @(posedge clk);
    rt_active = 1'b0;
    $display(
        "drain_rt: %0d drains in %0d rounds checked reads admitted after their turn, %0d turns while streaming, latest drain %0d cycles after its turn",
        rt_joined_drains, RT_ROUNDS, rt_stream_turns, rt_gap_worst);
  endtask

  // ---------------------------------------------------------------------------
  // REFRESH AT THE START OF A HOLD
  // A refresh below the postpone limit is raised in the cycle before the
  // refresh hold begins, as fy_refresh does when a switch settles. In the
  // hold the model asks only at the limit, and no REFpb or REFab may issue
  // below it. Each round starts with the queue empty, every bank closed and
  // the pull-in credit spent, so nothing but the hold can delay the REFpb.
  localparam int unsigned REFHOLD_ROUNDS = 24;
  localparam int unsigned REFHOLD_LENGTH = 12;

  bit          ref_hold_model;
  int          refhold_state;  // 0 wait, 1 raised, 2 in the hold
  int unsigned refhold_timer;
  int unsigned refhold_rounds_done;
  int unsigned refhold_ref_after;  // rounds whose request was served after the hold

  function automatic void refhold_clear();
    ref_hold_model      = 1'b0;
    refhold_state       = 0;
    refhold_timer       = 50;
    refhold_rounds_done = 0;
    refhold_ref_after   = 0;
  endfunction

  // Called before refresh_step, with the credit the request of this cycle
  // was driven from.
  function automatic void refhold_check();
    if ((ref_done || refab_done) && ref_hold && ref_credit < REF_CREDIT_MAX) begin
      fail($sformatf("refresh in the hold with credit %0d, below the limit", ref_credit));
    end
  endfunction

  // Called after refresh_step and before drive.
  function automatic void refhold_step();
    if (test_name != "refhold" || refhold_rounds_done >= REFHOLD_ROUNDS) return;
    unique case (refhold_state)
      0: begin
        if (refhold_timer != 0) begin
          refhold_timer--;
        end else if (ref_credit <= -int'(REF_CREDIT_MAX) && !(|bank_open_vector()) &&
                     cycle - last_refpb_any > 40) begin
          ref_credit    = $urandom_range(1, REF_CREDIT_MAX - 1);
          refhold_state = 1;
        end
      end
      1: begin
        ref_hold_model = 1'b1;
        refhold_timer  = REFHOLD_LENGTH;
        refhold_state  = 2;
      end
      default: begin
        if (refhold_timer != 0) begin
          refhold_timer--;
        end else begin
          ref_hold_model = 1'b0;
          if (ref_credit > 0) refhold_ref_after++;
          refhold_rounds_done++;
          refhold_timer = $urandom_range(40, 80);
          refhold_state = 0;
        end
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // ROWS OPEN AT A CONTROLLER RESET
  bit reset_was_open[NUM_BANKS];
  logic [ROW_W-1:0] reset_row[NUM_BANKS];
  bit reset_acted[NUM_BANKS];
  longint reset_old_rows;  // admissions to a row open at reset, before any new ACT
  bit rows_at_reset;  // reset only with rows open

  function automatic int open_bank_count();
    int count;
    count = 0;
    for (int b = 0; b < NUM_BANKS; b++) count += bank_open[b];
    return count;
  endfunction

  function automatic void reset_open_watch();
    if (phy_cmd[0].cmd == CMD_ACT) begin
      reset_acted[int'(bank_index(phy_cmd[0].bg, phy_cmd[0].bank))] = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // REFRESH MODEL
  int ref_credit;
  int ref_interval;
  int ref_next_bank;
  bit settle_all;

  function automatic void refresh_clear();
    ref_credit    = 0;
    ref_interval  = 0;
    ref_next_bank = 0;
  endfunction

  // One REFpb owed to a random bank, kept through the reset.
  function automatic void refresh_preset();
    ref_credit    = 1;
    ref_next_bank = $urandom_range(0, NUM_BANKS - 1);
    release_bank  = ref_next_bank;
  endfunction

  function automatic void refresh_step();
    if (ref_done) begin
      ref_credit--;
      ref_next_bank = (ref_next_bank + 1) % NUM_BANKS;
    end
    if (refab_done) begin
      ref_credit = (ref_credit - 16 < -8) ? -8 : ref_credit - 16;
      settle_all = 1'b0;
    end
    if (power_state != 2) begin
      ref_interval++;
      if (ref_interval >= refresh_interval()) begin
        ref_interval = 0;
        ref_credit++;
        if (ref_credit > 8) begin
          fail("refresh postponed past its limit");
          ref_credit = 8;
        end
      end
    end
    if (ref_credit < -8) fail("refresh pulled in past its limit");
  endfunction

  // ---------------------------------------------------------------------------
  // SEQUENCER MODEL
  phy_cmd_e    seq_cmds                                                                      [$];
  int unsigned seq_gap;
  int unsigned hold_timer;
  int          seq_state;  // 0 idle, 1 hold, 2 drain reads, 3 settle, 4 run commands, 5 wait
  bit          seq_back_to_back;  // commands without gaps, hold released with the last

  function automatic void sequencer_step();
    if (seq_state == 4 && inj_valid && inj_ready) begin
      inj_accept_cycle = cycle;
    end
    if (seq_state == 0 && test_name == "allbank" && cycle > 500) begin
      // All-bank commands straight into traffic, from the refresh side or
      // injected, with the hold released as the last one is taken.
      if (!settle_all && $urandom_range(0, 499) == 0) begin
        settle_all = 1'b1;
      end else if (!settle_all && $urandom_range(0, 499) == 0) begin
        hold_model = 1'b1;
        seq_back_to_back = 1'b1;
        seq_cmds = ($urandom_range(0, 1) == 0) ? {CMD_PREAB} : {CMD_PREAB, CMD_REFAB};
        seq_state = 4;
      end
    end else if (seq_state == 4 && seq_back_to_back) begin
      if (inj_valid && inj_ready) begin
        void'(seq_cmds.pop_front());
        if (seq_cmds.size() == 0) begin
          hold_model = 1'b0;
          seq_back_to_back = 1'b0;
          seq_state = 0;
          sequences_done++;
        end
      end
    end else if (seq_state == 0) begin
      if (sequencer_on && cycle > 500 && $urandom_range(0, 1999) == 0) begin
        hold_model = 1'b1;
        seq_state  = 1;
        hold_timer = $urandom_range(5, 60);
        case ($urandom_range(
            0, 2
        ))
          0: seq_cmds = {};
          1: seq_cmds = {CMD_PREAB, CMD_MRW, CMD_MRW, CMD_SRE, CMD_SRX, CMD_MRW};
          default: seq_cmds = {CMD_PDE, CMD_PDX};
        endcase
      end
    end else if (seq_state == 1) begin
      if (hold_timer != 0) begin
        hold_timer--;
      end else if (seq_cmds.size() == 0) begin
        hold_model = 1'b0;
        seq_state  = 0;
        sequences_done++;
      end else begin
        seq_state = 2;
      end
    end else if (seq_state == 2) begin
      if (returns.size() == 0) begin
        settle_all = (seq_cmds[0] == CMD_PREAB);
        seq_state  = 3;
      end
    end else if (seq_state == 3) begin
      if (!settle_all) begin
        seq_state = 4;
      end
    end else if (seq_state == 4) begin
      if (inj_valid && inj_ready) begin
        void'(seq_cmds.pop_front());
        seq_gap   = $urandom_range(0, 30);
        seq_state = 5;
      end
    end else if (seq_state == 5) begin
      if (seq_gap != 0) begin
        seq_gap--;
      end else if (seq_cmds.size() == 0) begin
        hold_model = 1'b0;
        seq_state  = 0;
        sequences_done++;
      end else begin
        seq_state = 4;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // ONE CYCLE
  function automatic void queue_step();
    bit          [DEPTH-1:0] freed;
    bit          [DEPTH-1:0] urgent_next;
    bit          [DEPTH-1:0] forcing_next;
    request_t                request;
    int                      slot;
    bit                      offer;
    expect_col_t             picked;

    freed = '0;

    // Column pick
    if (col_valid) begin
      int i;
      i = int'(col_idx);
      if (!q_valid[i] || q_issued[i] || q_deps[i] != 0) begin
        fail($sformatf("pick of entry %0d that is not eligible", i));
      end
      if (q_write[i] != wdb_rd_en || (wdb_rd_en && wdb_rd_idx != col_idx)) begin
        fail("WDB read does not follow the WR pick");
      end
      if (tag_valid != !q_write[i] || (tag_valid && tag_idx != col_idx)) begin
        fail("read tag does not follow the RD pick");
      end
      if (test_name == "b2b_winners") winner_watch(i);
      watch_served(i);
      picked = '{
          due: cycle + 1,
          write: q_write[i],
          addr: q_addr[i],
          data: q_data[i],
          strb: q_strb[i]
      };
      expect_col.push_back(picked);
      if (q_write[i]) begin
        leave(i);
        freed[i] = 1'b1;
      end else begin
        q_issued[i] = 1'b1;
        returns.push_back('{due: cycle + RD_LATENCY, idx: i});
      end
    end else if (wdb_rd_en || tag_valid) begin
      fail("WDB read or tag without a pick");
    end

    // Read returns
    while (returns.size() != 0 && returns[0].due <= cycle) begin
      return_t done;
      done = returns.pop_front();
      if (!q_retried[done.idx] && $urandom_range(0, 99) < rearm_pct) begin
        q_issued[done.idx]  = 1'b0;
        q_retried[done.idx] = 1'b1;
        rearmed++;
      end else begin
        leave(done.idx);
        freed[done.idx] = 1'b1;
      end
    end

    // Urgency: deadlines, waiting reads, and one level of inheritance per cycle.
    // Only the queue wait and its inheritance make an entry forcing.
    urgent_next  = '0;
    forcing_next = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (!q_valid[i]) continue;
      if (!hold_model) q_wait[i]++;
      if (q_deadline[i] > 0) q_deadline[i]--;
      if (q_deadline[i] == 0 && cfg.urgent_thresh != 0) urgent_next[i] = 1'b1;
      if (!q_write[i] && cfg.queue_wait_bound != 0 && cycle - q_admitted[i] >= cfg.queue_wait_bound
          ) begin
        urgent_next[i]  = 1'b1;
        forcing_next[i] = 1'b1;
      end
      if (q_urgent[i]) begin
        urgent_next[i] = 1'b1;
        urgent_next |= q_deps[i];
      end
      if (q_forcing[i]) begin
        forcing_next[i] = 1'b1;
        forcing_next |= q_deps[i];
      end
      if (q_wait[i] > longint'(watchdog)) begin
        fail($sformatf("entry %0d waited %0d cycles", i, q_wait[i]));
        q_wait[i] = NEVER;
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      q_urgent[i]  = q_valid[i] && urgent_next[i];
      q_forcing[i] = q_valid[i] && forcing_next[i];
    end
    if (urgent_rival_pair()) urgent_rivals++;

    // Admission, never into an entry that left this cycle
    refill();
    slot = -1;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (!q_valid[i] && !freed[i]) slot = i;
    end
    offer = first_after_reset || ($urandom_range(0, 99) < admit_pct);
    if (first_after_reset) begin
      first_after_reset = 1'b0;
      first_after_reset_slot = (admit_enable && slot >= 0 && pending_requests.size() != 0) ?
          slot : -2;
    end
    if (admit_enable && slot >= 0 && pending_requests.size() != 0 && offer) begin
      request = pending_requests.pop_front();
      q_valid[slot] = 1'b1;
      q_write[slot] = request.write;
      q_issued[slot] = 1'b0;
      q_retried[slot] = 1'b0;
      q_urgent[slot] = 1'b0;
      q_forcing[slot] = 1'b0;
      q_port[slot] = request.port;
      q_addr[slot] = request.addr;
      q_stamp[slot] = stamp_next++;
      q_deadline[slot] = request.deadline;
      q_wait[slot] = 0;
      q_admitted[slot] = cycle;
      q_data[slot] = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      q_strb[slot] = $urandom;
      q_deps[slot] = '0;
      q_row_hit[slot] = table_hit(request.addr);
      admitted_now.push_back('{idx: slot, stamp: q_stamp[slot], bank: entry_bank(slot),
                             row: request.addr.row});
      if (test_name == "dir_c2" && !request.write && entry_bank(
              slot
          ) == C2_BANK && int'(request.addr.col) == c2_read_col) begin
        c2_admitted();
      end
      if (test_name == "reset_open" && resets_done != 0 && reset_was_open[entry_bank(
              slot
          )] && reset_row[entry_bank(
              slot
          )] == request.addr.row && !reset_acted[entry_bank(
              slot
          )]) begin
        reset_old_rows++;
        if (q_row_hit[slot])
          fail($sformatf("entry %0d admitted as a hit to a row open at reset", slot));
      end
      for (int j = 0; j < DEPTH; j++) begin
        if (j != slot && q_valid[j] && same_block(
                q_addr[j], request.addr
            ) && (request.write || q_write[j])) begin
          q_deps[slot][j] = 1'b1;
        end
      end
      admitted++;
    end
  endfunction

  task automatic drive();
    int unsigned writes;
    writes = 0;
    for (int i = 0; i < DEPTH; i++) begin
      entry[i].valid    <= q_valid[i];
      entry[i].write    <= q_write[i];
      entry[i].issued   <= q_issued[i];
      entry[i].eligible <= (q_deps[i] == 0);
      entry[i].urgent   <= q_urgent[i];
      entry[i].forcing  <= q_forcing[i];
      entry[i].retried  <= q_retried[i];
      entry[i].port     <= PORT_W'(q_port[i]);
      entry[i].slot     <= QUEUE_IDX_W'(i);
      entry[i].bg       <= q_addr[i].bg;
      entry[i].bank     <= q_addr[i].bank;
      entry[i].row      <= q_addr[i].row;
      entry[i].col      <= q_addr[i].col;
      entry[i].bank_oh  <= NUM_BANKS'(1) << bank_index(q_addr[i].bg, q_addr[i].bank);
      entry[i].row_hit  <= q_valid[i] && q_row_hit[i];
      for (int j = 0; j < DEPTH; j++) begin
        older[i][j] <= q_valid[i] && q_valid[j] && (q_stamp[j] < q_stamp[i]);
      end
      if (q_valid[i] && q_write[i]) writes++;
    end
    write_count <= (QUEUE_IDX_W + 1)'(writes);
    if (wdb_rd_en) begin
      wdb_rd_data <= q_data[wdb_rd_idx];
      wdb_rd_strb <= q_strb[wdb_rd_idx];
    end
    ref_pending <= ref_hold_model ? (ref_credit >= 8) : (ref_credit > 0);
    ref_urgent <= ref_credit >= 8;
    ref_pullin <= (!ref_hold_model || ref_credit >= 8) && ref_credit > -8;
    ref_hold <= ref_hold_model;
    ref_bank <= BANK_W'(ref_next_bank);
    ref_all <= settle_all;
    hold <= hold_model;
    rt_wait <= rt_waits();
    inj_valid <= (seq_state == 4);
    inj_cmd <= '{
        cmd: (seq_cmds.size() != 0) ? seq_cmds[0] : CMD_NOP,
        bg: '0,
        bank: '0,
        row: '0,
        col: '0,
        mr_addr: 8'h10,
        mr_data: 8'h01
    };
  endtask

  // ---------------------------------------------------------------------------
  // TIMING TABLES
  function automatic timing_t table_sp(input int sp);
    timing_t t;
    unique case (sp)
      0:
      t = '{
          t_rcd: 6,
          t_rp: 6,
          t_ras: 14,
          t_rtp: 3,
          t_wr: 14,
          t_rrd: 2,
          t_faw: 7,
          t_ccd_s: 1,
          t_ccd_l: 2,
          t_wtr: 8,
          t_rtw: 4,
          t_rfcpb: 29,
          t_rfcab: 68,
          t_pbr2pbr: 29,
          t_mrw: 4,
          t_mrd: 5,
          t_xp: 3,
          t_cke: 3,
          t_xsr: 70,
          t_sr: 5,
          t_refipb: 78
      };
      1:
      t = '{
          t_rcd: 3,
          t_rp: 3,
          t_ras: 7,
          t_rtp: 2,
          t_wr: 7,
          t_rrd: 1,
          t_faw: 4,
          t_ccd_s: 1,
          t_ccd_l: 1,
          t_wtr: 4,
          t_rtw: 3,
          t_rfcpb: 15,
          t_rfcab: 34,
          t_pbr2pbr: 15,
          t_mrw: 2,
          t_mrd: 3,
          t_xp: 2,
          t_cke: 2,
          t_xsr: 35,
          t_sr: 3,
          t_refipb: 39
      };
      default:
      t = '{
          t_rcd: 2,
          t_rp: 2,
          t_ras: 4,
          t_rtp: 1,
          t_wr: 4,
          t_rrd: 1,
          t_faw: 2,
          t_ccd_s: 1,
          t_ccd_l: 1,
          t_wtr: 2,
          t_rtw: 2,
          t_rfcpb: 8,
          t_rfcab: 17,
          t_pbr2pbr: 8,
          t_mrw: 1,
          t_mrd: 2,
          t_xp: 1,
          t_cke: 1,
          t_xsr: 18,
          t_sr: 2,
          t_refipb: 19
      };
    endcase
    return t;
  endfunction

  // Random table: every parameter from 0 to twice its SP0 value, with a
  // refresh interval long enough for the per-bank refresh rate.
  function automatic timing_t table_random();
    timing_t t;
    t = table_sp(0);
    t.t_rcd = TIMER_W'($urandom_range(0, 12));
    t.t_rp = TIMER_W'($urandom_range(0, 12));
    t.t_ras = TIMER_W'($urandom_range(0, 28));
    t.t_rtp = TIMER_W'($urandom_range(0, 6));
    t.t_wr = TIMER_W'($urandom_range(0, 28));
    t.t_rrd = TIMER_W'($urandom_range(0, 4));
    t.t_faw = TIMER_W'($urandom_range(0, 14));
    t.t_ccd_s = TIMER_W'($urandom_range(0, 2));
    t.t_ccd_l = TIMER_W'($urandom_range(0, 4));
    t.t_wtr = TIMER_W'($urandom_range(0, 16));
    t.t_rtw = TIMER_W'($urandom_range(0, 8));
    t.t_rfcpb = TIMER_W'($urandom_range(1, 40));
    t.t_pbr2pbr = TIMER_W'($urandom_range(1, 40));
    t.t_rfcab = TIMER_W'($urandom_range(1, 90));
    t.t_mrw = TIMER_W'($urandom_range(0, 8));
    t.t_mrd = TIMER_W'($urandom_range(0, 10));
    t.t_xp = TIMER_W'($urandom_range(0, 6));
    t.t_cke = TIMER_W'($urandom_range(0, 6));
    t.t_xsr = TIMER_W'($urandom_range(0, 90));
    t.t_sr = TIMER_W'($urandom_range(0, 10));
    t.t_refipb = REFI_W'(2 * ((t.t_pbr2pbr > t.t_rfcpb) ? t.t_pbr2pbr : t.t_rfcpb) + 40 +
                         $urandom_range(0, 60));
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // MAIN
  longint reset_at;

  longint trace_from;
  longint trace_to;

  always @(posedge clk) begin
    if (rst_n && cycle >= trace_from && cycle < trace_to) begin
      int valid_count;
      int waiting;
      valid_count = 0;
      waiting = 0;
      for (int i = 0; i < DEPTH; i++) begin
        valid_count += q_valid[i];
        waiting += q_valid[i] && !q_issued[i];
      end
      $display("%0d wc=%0d valid=%0d waiting=%0d row=%s b%0d col=%s b%0d open=%b", cycle,
               write_count, valid_count, waiting, phy_cmd[0].cmd.name(), bank_index(
               phy_cmd[0].bg, phy_cmd[0].bank), phy_cmd[1].cmd.name(), bank_index(
               phy_cmd[1].bg, phy_cmd[1].bank), bank_open_vector());
    end
  end

  function automatic logic [NUM_BANKS-1:0] bank_open_vector();
    for (int b = 0; b < NUM_BANKS; b++) bank_open_vector[b] = bank_open[b];
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (in_reset) begin
        in_reset = 1'b0;
        release_cycle = cycle;
      end
      check_phy();
      row_table_check();
      release_check();
      prepare_watch();
      same_cycle_watch();
      rcd_watch();
      c2_watch();
      drain_watch();
      rt_watch();
      allbank_watch();
      reset_open_watch();
      refhold_check();
      refresh_step();
      refhold_step();
      row_hit_rewrite();
      rt_step();
      queue_step();
      admitted_last = admitted_now;
      admitted_now.delete();
      sequencer_step();
      cycle++;
    end else begin
      in_reset = 1'b1;
      cycle++;
    end
    drive();
  end

  initial begin
    int unsigned seed;
    int unsigned sp;
    real         util;

    if (!$value$plusargs("test=%s", test_name)) test_name = "mix";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sp=%d", sp)) sp = 0;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;
    void'($urandom(seed));

    watchdog             = 4000;
    rearm_pct            = 0;
    urgent_pct           = 0;
    hazard_rows          = 0;
    admit_pct            = 100;
    sequencer_on         = 1'b0;
    reset_on             = 1'b0;
    directed             = 1'b0;
    ref_at_release       = 1'b0;
    util_target          = 0.0;
    measure_from         = 2000;
    measure_to           = run_cycles;

    timing               = table_sp(0);
    cfg                  = '0;
    cfg.wr_high          = 6'd32;
    cfg.wr_low           = 6'd8;
    cfg.drain_min        = 6'd8;
    cfg.drain_cycles     = 8'd64;
    cfg.urgent_thresh    = 8'd4;
    cfg.queue_wait_bound = 16'd1024;
    cfg.idle_close       = 8'd0;
    for (int p = 0; p < MAX_PORTS; p++) begin
      port_cfg[p] = '0;
      port_cfg[p].hit_cap = 6'd16;
    end

    unique case (test_name)
      "seq": util_target = 0.9;
      "rand": util_target = 0.6;
      "seqrand", "b2b": ;
      "mix": begin
        timing = table_random();
        rearm_pct = 5;
        urgent_pct = 5;
        hazard_rows = 4;
        sequencer_on = 1'b1;
        admit_pct = $urandom_range(10, 100);
        cfg.idle_close = 8'($urandom_range(0, 40));
        cfg.wr_high = 6'($urandom_range(4, 40));
        cfg.wr_low = 6'($urandom_range(0, 8));
        for (int p = 0; p < MAX_PORTS; p++) begin
          port_cfg[p].hit_cap = 6'($urandom_range(0, 8));
        end
        watchdog = 6000;
      end
      "rowfight": begin
        timing = (seed == 1) ? table_sp(0) : table_random();
        rearm_pct = 5;
        urgent_pct = 10;
        cfg.queue_wait_bound = 16'd16;
        cfg.idle_close = 8'd4;
      end
      "reset", "refreset": begin
        timing = table_random();
        rearm_pct = 5;
        urgent_pct = 5;
        hazard_rows = 4;
        sequencer_on = 1'b1;
        reset_on = 1'b1;
        ref_at_release = (test_name == "refreset");
      end
      "prepare": begin
        directed = 1'b1;
        measure_from = 0;
      end
      "admit_act": begin
        // No urgency, and a hit cap that never ends a streak, so nothing but
        // a stale row-hit bit can reopen a row.
        cfg.queue_wait_bound = 16'd0;
        for (int p = 0; p < MAX_PORTS; p++) port_cfg[p].hit_cap = 6'd63;
      end
      "admit_pre": begin
        directed = 1'b1;
        measure_from = 0;
        cfg.idle_close = 8'd6;
      end
      "b2b_winners": timing = table_sp(1);
      "act_rcd": begin
        directed = 1'b1;
        measure_from = 0;
        timing = table_sp(sp);
      end
      "allbank": begin
        timing = (seed == 1) ? table_sp(0) : table_random();
        hazard_rows = 4;
      end
      "reset_open": begin
        timing = table_random();
        hazard_rows = 4;
        reset_on = 1'b1;
      end
      "dir_c2": begin
        directed = 1'b1;
        measure_from = 0;
      end
      "drain_d1", "drain_d3": begin
        directed = 1'b1;
        measure_from = 0;
        cfg.wr_high = 6'd16;
        cfg.wr_low = 6'd2;
        cfg.drain_min = (test_name == "drain_d1") ? 6'd8 : 6'd14;
        cfg.drain_cycles = (test_name == "drain_d1") ? 8'd255 : 8'd64;
      end
      "refhold": begin
        directed = 1'b1;
        measure_from = 0;
      end
      "drain_d2": begin
        directed = 1'b1;
        measure_from = 0;
        cfg.wr_high = 6'd16;
        cfg.wr_low = 6'd4;
      end
      "drain_rt": begin
        directed = 1'b1;
        measure_from = 0;
        cfg.wr_high = 6'd16;
        cfg.wr_low = 6'd2;
        cfg.drain_min = 6'd14;
        cfg.drain_cycles = 8'd64;
      end
      default: begin
        $fatal(1, "TEST FAILED: unknown test %s", test_name);
      end
    endcase
    if (test_name == "b2b") begin
      timing = table_sp(1);
    end

    begin
      int unsigned value;
      if ($value$plusargs("wr_high=%d", value)) cfg.wr_high = 6'(value);
      if ($value$plusargs("t_wr=%d", value)) timing.t_wr = 8'(value);
      if ($value$plusargs("t_rrd=%d", value)) timing.t_rrd = 8'(value);
      if ($value$plusargs("t_faw=%d", value)) timing.t_faw = 8'(value);
      if ($value$plusargs("t_wtr=%d", value)) timing.t_wtr = 8'(value);
      if ($value$plusargs("t_ccd_l=%d", value)) timing.t_ccd_l = 8'(value);
      if ($value$plusargs("t_ras=%d", value)) timing.t_ras = 8'(value);
      if ($value$plusargs("t_rp=%d", value)) timing.t_rp = 8'(value);
      if ($value$plusargs("wr_low=%d", value)) cfg.wr_low = 6'(value);
      if ($value$plusargs("queue_wait=%d", value)) cfg.queue_wait_bound = 16'(value);
      if ($value$plusargs("hit_cap=%d", value)) begin
        for (int p = 0; p < MAX_PORTS; p++) port_cfg[p].hit_cap = 6'(value);
      end
    end
    $display("test %s seed %0d cycles %0d", test_name, seed, run_cycles);
    $display("timing %p", timing);

    cycle = 0;
    errors = 0;
    stamp_next = 0;
    seq_port = 0;
    // Each port streams its own buffer, one bank apart, so the four streams
    // move through the banks together instead of colliding on rows.
    for (int p = 0; p < MAX_PORTS; p++) begin
      seq_next[p] = 0;
      seq_base[p] = longint'(p) * ((1 << 20) + (1 << 14));
    end
    hold_model = 1'b0;
    settle_all = 1'b0;
    seq_state = 0;
    admit_enable = 1'b1;
    first_after_reset = 1'b0;
    queue_clear();
    checker_clear();
    refresh_clear();
    reset_at = $urandom_range(run_cycles / 4, run_cycles / 2);
    in_reset = 1'b0;
    release_cycle = NEVER;
    release_refpbs = 0;
    prepare_write_bank = -1;
    prepare_rounds_done = 0;
    act_same_cycle = 0;
    pre_same_cycle = 0;
    act_watch_served = 0;
    pre_watch_served = 0;
    winner_bank = -1;
    winner_cycle = NEVER;
    winner_second = -1;
    winner_pairs = 0;
    inj_accept_cycle = NEVER;
    preab_by_refresh = 0;
    preab_injected = 0;
    refab_by_refresh = 0;
    refab_injected = 0;
    seq_back_to_back = 1'b0;
    rcd_bank = -1;
    rcd_worst = 0;
    rcd_rounds_done = 0;
    c2_background = 1'b0;
    c2_read_col = -1;
    c2_rounds_done = 0;
    drain_clear();
    rt_clear();
    refhold_clear();
    drain_d2_on = 1'b0;
    reset_old_rows = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      reset_was_open[b] = 1'b0;
      reset_acted[b] = 1'b0;
    end
    if (ref_at_release) refresh_preset();

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    if (reset_on) begin
      // Reset in mid-traffic, with an admission in the first cycle after it.
      rows_at_reset = (test_name == "reset_open");
      // Polled at every cycle step rather than waited on. The simulator
      // evaluates a function call in a wait condition only once, and in a
      // coverage build the whole condition, so the wait never ended there.
      while (!(cycle >= reset_at &&
               (!rows_at_reset || open_bank_count() >= 3 || cycle >= reset_at + watchdog))) begin
        @(cycle);
      end
      if (rows_at_reset) begin
        $display("reset at %0d with %0d banks open", cycle, open_bank_count());
        if (open_bank_count() < 3) fail("fewer than three banks open at the reset");
        for (int b = 0; b < NUM_BANKS; b++) begin
          reset_was_open[b] = bank_open[b];
          reset_row[b] = bank_row[b];
          reset_acted[b] = 1'b0;
        end
      end
      rst_n <= 1'b0;
      queue_clear();
      checker_clear();
      refresh_clear();
      if (ref_at_release) refresh_preset();
      pending_requests.delete();
      served = admitted;
      hold_model = 1'b0;
      settle_all = 1'b0;
      seq_state = 0;
      seq_cmds = {};
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      first_after_reset = 1'b1;
      first_after_reset_slot = -1;
      resets_done++;
      // The request admitted in the first cycle out of reset must be served.
      wait (first_after_reset_slot != -1);
      if (first_after_reset_slot < 0) begin
        fail("no admission in the first cycle after reset");
      end else begin
        longint admitted_at;
        admitted_at = q_admitted[first_after_reset_slot];
        wait (!q_valid[first_after_reset_slot] || cycle > admitted_at + watchdog);
        if (q_valid[first_after_reset_slot] && q_admitted[first_after_reset_slot] == admitted_at) begin
          fail("the first request after reset was not served");
        end else begin
          $display("first request after reset admitted at %0d and served", admitted_at);
        end
      end
    end

    if (test_name == "prepare") prepare_rounds();
    if (test_name == "admit_pre") admit_pre_rounds();
    if (test_name == "act_rcd") act_rcd_rounds();
    if (test_name == "dir_c2") dir_c2_rounds();
    if (test_name == "drain_d1") drain_d1_rounds();
    if (test_name == "drain_d2") drain_d2_rounds();
    if (test_name == "drain_d3") drain_d3_rounds();
    if (test_name == "drain_rt") drain_rt_rounds();

    wait (cycle >= run_cycles);

    // Drain: no new requests, everything queued must be served.
    admit_enable = 1'b0;
    pending_requests.delete();
    sequencer_on = 1'b0;
    wait ((seq_state == 0 && served == admitted) || cycle >= run_cycles + watchdog);
    repeat (20) @(posedge clk);
    if (served != admitted) fail($sformatf("%0d requests never served", admitted - served));
    for (int i = 0; i < DEPTH; i++) begin
      if (q_valid[i]) fail($sformatf("entry %0d still queued at the end", i));
    end

    util = real'(col_in_window) / real'(measure_to - measure_from);
    $display("admitted %0d served %0d rearmed %0d", admitted, served, rearmed);
    $display(
        "ACT %0d PRE %0d REFpb %0d REFab %0d same-bank back-to-back %0d sequences %0d resets %0d",
        act_count, pre_count, refpb_count, refab_count, same_bank_b2b, sequences_done, resets_done);
    $display(
        "PRE to a bank with no queued request %0d, REFpb pulled in %0d, admit %0d%%, idle close %0d",
        idle_pre_count, pullin_count, admit_pct, cfg.idle_close);
    $display("column commands per cycle %0.3f over cycles %0d to %0d", util, measure_from,
             measure_to);
    if (util_target > 0.0 && util < util_target) begin
      fail($sformatf("utilization %0.3f below %0.2f", util, util_target));
    end
    if (test_name == "b2b" && same_bank_b2b == 0) begin
      fail("no bank took column commands on consecutive cycles");
    end
    if (reset_on && resets_done == 0) fail("reset was not applied");
    if (ref_at_release) begin
      $display("REFpb in the third cycle out of reset %0d of %0d", release_refpbs, resets_done + 1);
      if (release_refpbs != resets_done + 1) fail("a reset ended without its REFpb check");
    end
    if (test_name == "prepare") begin
      $display("prepare rounds passed %0d of %0d", prepare_rounds_done, PREPARE_ROUNDS);
      if (prepare_rounds_done != PREPARE_ROUNDS) fail("prepare rounds missing");
    end
    if (test_name == "rowfight") begin
      $display("cycles with urgent misses to two rows of one bank %0d", urgent_rivals);
      if (urgent_rivals == 0) fail("no urgent misses met on one bank");
    end
    $display("admissions in the pick cycle of a row command to their row: ACT %0d PRE %0d",
             act_same_cycle, pre_same_cycle);
    if (test_name == "admit_act") begin
      $display("served from the ACT they were admitted with %0d", act_watch_served);
      if (act_same_cycle == 0) fail("no admission met an ACT to its row");
      if (act_watch_served != act_same_cycle) fail("an entry admitted with its ACT was not served");
    end
    if (test_name == "admit_pre") begin
      $display("served after the PRE they were admitted with %0d", pre_watch_served);
      if (pre_same_cycle == 0) fail("no admission met a PRE of its row");
      if (pre_watch_served != pre_same_cycle) fail("an entry admitted with a PRE was not served");
    end
    if (test_name == "b2b_winners") begin
      $display("first and second hit of one bank on consecutive cycles %0d", winner_pairs);
      if (winner_pairs == 0) fail("no bank took its first and second hit back to back");
    end
    if (test_name == "act_rcd") begin
      $display("ACT rounds passed %0d of %0d", rcd_rounds_done, RCD_ROUNDS);
      if (rcd_rounds_done != RCD_ROUNDS) fail("ACT rounds missing");
    end
    if (test_name == "allbank") begin
      $display(
          "PREab with hits queued %0d from refresh, %0d injected; REFab with work queued %0d from refresh, %0d injected",
          preab_by_refresh, preab_injected, refab_by_refresh, refab_injected);
      if (preab_by_refresh == 0 || preab_injected == 0 || refab_by_refresh == 0 ||
          refab_injected == 0) begin
        fail("an all-bank command never met queued work");
      end
    end
    if (test_name == "reset_open") begin
      $display("admissions to a row open at reset before its bank was opened again %0d",
               reset_old_rows);
      if (reset_old_rows == 0) fail("no request to a row open at reset");
    end
    if (test_name == "dir_c2") begin
      $display("read rounds passed %0d of %0d", c2_rounds_done, C2_ROUNDS);
      if (c2_rounds_done != C2_ROUNDS) fail("read rounds missing");
    end
    if (test_name inside {"drain_d1", "drain_d3"}) begin
      $display("drain rounds passed %0d of %0d, turn sets served before the next WR %0d",
               drain_rounds_done, DRAIN_ROUNDS, drain_turn_checks);
      if (drain_rounds_done != DRAIN_ROUNDS) fail("drain rounds missing");
      if (drain_turn_checks < DRAIN_ROUNDS) fail("a round ended without a turn set checked");
    end
    if (test_name == "drain_rt") begin
      if (rt_joined_drains < RT_ROUNDS)
        fail("fewer drains than rounds found reads admitted after the turn");
      if (rt_stream_turns < 10) fail("fewer than 10 turns while streaming");
    end
    if (test_name == "refhold") begin
      $display("hold rounds %0d of %0d, request still owed as the hold ended %0d",
               refhold_rounds_done, REFHOLD_ROUNDS, refhold_ref_after);
      if (refhold_rounds_done != REFHOLD_ROUNDS) fail("hold rounds missing");
    end
    if (test_name == "drain_d2") begin
      $display("write runs ended by an RD %0d, turn sets served before the next WR %0d",
               drain_turns, drain_turn_checks);
      if (drain_turn_checks < 20) fail("fewer than 20 turn sets checked");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
