// Address map, command queue with dependency vectors and age order, write data buffer.
module fy_mapq
  import fy_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH,
    parameter int unsigned RT_PORT = MAX_PORTS,  // MAX_PORTS means no real-time port
    parameter int unsigned OVER_MARGIN = DEPTH / 4  // entries kept free of over-budget admissions
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Only the hash enable, urgency settings and real-time reserve are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_cfg_t                                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // ADMISSION
    input  logic                                      adm_valid_i,
    input  mem_req_t                                  adm_i,
    input  logic                                      adm_in_budget_i,
    output logic                                      space_gen_o,
    output logic                                      space_rt_o,
    output logic                                      spare_gen_o,
    output logic                                      spare_rt_o,
    // ENTRY STATE
    output queue_entry_t [      DEPTH-1:0]            entry_o,
    output logic         [      DEPTH-1:0][DEPTH-1:0] older_o,
    output logic         [  QUEUE_IDX_W:0]            write_count_o,
    output logic         [  QUEUE_IDX_W:0]            read_count_o,
    output logic                                      empty_o,
    // COLUMN ISSUE
    input  logic                                      col_valid_i,
    input  logic         [QUEUE_IDX_W-1:0]            col_idx_i,
    // READ COMPLETION
    input  logic                                      done_valid_i,
    input  logic         [QUEUE_IDX_W-1:0]            done_idx_i,
    input  logic                                      rearm_valid_i,
    input  logic         [QUEUE_IDX_W-1:0]            rearm_idx_i,
    // WRITE DATA
    input  logic                                      wdb_rd_en_i,
    input  logic         [QUEUE_IDX_W-1:0]            wdb_rd_idx_i,
    output logic         [ AXI_DATA_W-1:0]            wdb_rd_data_o,
    output logic         [ AXI_STRB_W-1:0]            wdb_rd_strb_o,
    // OPEN ROWS
    input  row_cmd_t                                  row_cmd_i,
    input  logic         [  NUM_BANKS-1:0]            bank_open_i,
    input  logic         [  NUM_BANKS-1:0][ROW_W-1:0] bank_row_i
);

  `include "fy_assert.svh"

  localparam int unsigned CountWidth = QUEUE_IDX_W + 1;
  localparam int unsigned WdbWidth = AXI_DATA_W + AXI_STRB_W;
  localparam int unsigned IdxWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // ENTRY STATE
  logic       [DEPTH-1:0]                 valid_q;
  logic       [DEPTH-1:0]                 write_q;
  logic       [DEPTH-1:0]                 issued_q;
  logic       [DEPTH-1:0]                 retried_q;
  logic       [DEPTH-1:0][    PORT_W-1:0] port_q;
  logic       [DEPTH-1:0][ROB_SLOT_W-1:0] slot_q;
  dram_addr_t [DEPTH-1:0]                 block_q;
  logic       [DEPTH-1:0][ NUM_BANKS-1:0] bank_oh_q;
  logic       [DEPTH-1:0]                 row_hit_q;
  logic       [DEPTH-1:0][     DEPTH-1:0] dep;
  logic       [DEPTH-1:0]                 eligible;
  logic       [DEPTH-1:0]                 urgent;
  logic       [DEPTH-1:0]                 forcing;

  // ADDRESS DECODE
  dram_addr_t                             adm_block;

  assign adm_block = addr_decode(adm_i.baddr, cfg_i.hash_en);

  // ROW HITS
  // An admission compares against the live table, which already holds the
  // row command of the last cycle. Valid entries take that command at the
  // next edge instead, the one admitted in its pick cycle included.
  logic [   BANK_W-1:0] adm_bank;
  logic [NUM_BANKS-1:0] adm_bank_oh;
  logic                 adm_row_hit;
  logic                 row_cmd_act;
  logic                 row_cmd_close;

  assign adm_bank = bank_index(adm_block.bg, adm_block.bank);
  assign adm_bank_oh = NUM_BANKS'(1) << adm_bank;
  assign adm_row_hit = bank_open_i[adm_bank] && (bank_row_i[adm_bank] == adm_block.row);
  assign row_cmd_act = row_cmd_i.valid && (row_cmd_i.cmd == CMD_ACT);
  assign row_cmd_close = row_cmd_i.valid &&
      (row_cmd_i.cmd inside {CMD_PRE, CMD_PREAB, CMD_REFPB, CMD_REFAB});

  // COLUMN AND COMPLETION EVENTS
  logic [DEPTH-1:0] col_hit;
  logic [DEPTH-1:0] done_hit;
  logic [DEPTH-1:0] rearm_hit;
  logic [DEPTH-1:0] write_leave;
  logic [DEPTH-1:0] leave;
  logic [      1:0] leave_count;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      col_hit[i]   = col_valid_i && (col_idx_i == QUEUE_IDX_W'(i));
      done_hit[i]  = done_valid_i && (done_idx_i == QUEUE_IDX_W'(i));
      rearm_hit[i] = rearm_valid_i && (rearm_idx_i == QUEUE_IDX_W'(i));
    end
  end

  assign write_leave = col_hit & write_q;
  assign leave = write_leave | done_hit;
  assign leave_count = 2'(|write_leave) + 2'(done_valid_i);

  // REAL-TIME ENTRIES
  localparam bit HasRtPort = RT_PORT < MAX_PORTS;

  logic [DEPTH-1:0] rt_entry;
  logic             adm_rt;
  logic [      1:0] rt_leave_count;

  for (genvar i = 0; i < DEPTH; i++) begin : g_rt_entry
    assign rt_entry[i] = HasRtPort && valid_q[i] && (port_q[i] == PORT_W'(RT_PORT));
  end

  assign adm_rt = HasRtPort && adm_valid_i && (adm_i.port == PORT_W'(RT_PORT));
  assign rt_leave_count = 2'(|(write_leave & rt_entry)) + 2'(|(done_hit & rt_entry));

  // ALLOCATION
  logic [   DEPTH-1:0] alloc_onehot;
  logic [IdxWidth-1:0] alloc_idx;
  logic [   DEPTH-1:0] alloc;

  fy_mapq_alloc #(
      .DEPTH      (DEPTH),
      .RT_PORT    (RT_PORT),
      .OVER_MARGIN(OVER_MARGIN)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rt_reserve_i    (cfg_i.rt_reserve),
      .valid_i         (valid_q),
      .adm_valid_i     (adm_valid_i),
      .leave_count_i   (leave_count),
      .adm_rt_i        (adm_rt),
      .rt_leave_count_i(rt_leave_count),
      .alloc_onehot_o  (alloc_onehot),
      .alloc_idx_o     (alloc_idx),
      .space_gen_o     (space_gen_o),
      .space_rt_o      (space_rt_o),
      .spare_gen_o     (spare_gen_o),
      .spare_rt_o      (spare_rt_o)
  );

  assign alloc = adm_valid_i ? alloc_onehot : '0;

  // ENTRY REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      write_q   <= '0;
      issued_q  <= '0;
      retried_q <= '0;
      port_q    <= '0;
      slot_q    <= '0;
      block_q   <= '0;
      bank_oh_q <= '0;
      row_hit_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (alloc[i]) begin
          valid_q[i]   <= 1'b1;
          write_q[i]   <= adm_i.write;
          issued_q[i]  <= 1'b0;
          retried_q[i] <= 1'b0;
          port_q[i]    <= adm_i.port;
          slot_q[i]    <= adm_i.slot;
          block_q[i]   <= adm_block;
          bank_oh_q[i] <= adm_bank_oh;
          row_hit_q[i] <= adm_row_hit;
        end else begin
          if (valid_q[i] && |(bank_oh_q[i] & row_cmd_i.bank_oh)) begin
            if (row_cmd_act) begin
              row_hit_q[i] <= (block_q[i].row == row_cmd_i.row);
            end else if (row_cmd_close) begin
              row_hit_q[i] <= 1'b0;
            end
          end
          if (leave[i]) begin
            valid_q[i] <= 1'b0;
          end
          if (col_hit[i] && !write_q[i]) begin
            issued_q[i] <= 1'b1;
          end else if (rearm_hit[i]) begin
            issued_q[i]  <= 1'b0;
            retried_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // DEPENDENCIES
  fy_mapq_dep #(
      .DEPTH(DEPTH)
  ) u_dep (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (valid_q),
      .write_i       (write_q),
      .block_i       (block_q),
      .leave_i       (leave),
      .alloc_valid_i (adm_valid_i),
      .alloc_onehot_i(alloc_onehot),
      .adm_write_i   (adm_i.write),
      .adm_block_i   (adm_block),
      .dep_o         (dep),
      .eligible_o    (eligible)
  );

  // AGE
  fy_mapq_age #(
      .DEPTH(DEPTH)
  ) u_age (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (valid_q),
      .alloc_valid_i (adm_valid_i),
      .alloc_onehot_i(alloc_onehot),
      .older_o       (older_o)
  );

  // URGENCY
  // Only an entry admitted within its port's budget keeps its deadline. The
  // others are bounded by the queue wait alone and still inherit urgency. A
  // real-time entry admitted within budget is urgent for as long as it is
  // queued, whatever its deadline.
  logic [DEADLINE_W-1:0] adm_deadline;
  logic                  adm_rt_budget;

  assign adm_deadline  = adm_in_budget_i ? adm_i.deadline : '0;
  assign adm_rt_budget = adm_rt && adm_in_budget_i;

  fy_mapq_urgency #(
      .DEPTH(DEPTH)
  ) u_urgency (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .urgent_thresh_i(cfg_i.urgent_thresh),
      .queue_wait_i   (cfg_i.queue_wait_bound),
      .valid_i        (valid_q),
      .leave_i        (leave),
      .alloc_valid_i  (adm_valid_i),
      .alloc_onehot_i (alloc_onehot),
      .adm_write_i    (adm_i.write),
      .adm_deadline_i (adm_deadline),
      .adm_rt_budget_i(adm_rt_budget),
      .dep_i          (dep),
      .urgent_o       (urgent),
      .forcing_o      (forcing)
  );

  // ENTRY OUTPUTS
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_o[i].valid    = valid_q[i];
      entry_o[i].write    = write_q[i];
      entry_o[i].issued   = issued_q[i];
      entry_o[i].eligible = eligible[i];
      entry_o[i].urgent   = urgent[i];
      entry_o[i].forcing  = forcing[i];
      entry_o[i].retried  = retried_q[i];
      entry_o[i].port     = port_q[i];
      entry_o[i].slot     = slot_q[i];
      entry_o[i].bg       = block_q[i].bg;
      entry_o[i].bank     = block_q[i].bank;
      entry_o[i].row      = block_q[i].row;
      entry_o[i].col      = block_q[i].col;
      entry_o[i].bank_oh  = bank_oh_q[i];
      entry_o[i].row_hit  = row_hit_q[i];
    end
  end

  // COUNTS
  logic [CountWidth-1:0] write_count_q;
  logic [CountWidth-1:0] read_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_count_q <= '0;
      read_count_q  <= '0;
    end else begin
      write_count_q <= write_count_q + CountWidth'(adm_valid_i && adm_i.write) -
          CountWidth'(|write_leave);
      read_count_q <= read_count_q + CountWidth'(adm_valid_i && !adm_i.write) -
          CountWidth'(done_valid_i);
    end
  end

  assign write_count_o = write_count_q;
  assign read_count_o = read_count_q;
  assign empty_o = valid_q == '0;

  // WRITE DATA BUFFER
  // Written at admission and read in the cycle the WR is picked, so an entry
  // freed by that WR can take new data in the next cycle.
  logic [WdbWidth-1:0] wdb_rd_word;

  fy_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WdbWidth)
  ) u_wdb (
      .clk_i  (clk_i),
      .we_i   (adm_valid_i && adm_i.write),
      .waddr_i(alloc_idx),
      .wdata_i({adm_i.strb, adm_i.data}),
      .re_i   (wdb_rd_en_i),
      .raddr_i(wdb_rd_idx_i[IdxWidth-1:0]),
      .rdata_o(wdb_rd_word)
  );

  assign wdb_rd_data_o = wdb_rd_word[AXI_DATA_W-1:0];
  assign wdb_rd_strb_o = wdb_rd_word[WdbWidth-1:AXI_DATA_W];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic                  dep_older_ok;
  logic [CountWidth-1:0] write_popcount;
  logic [CountWidth-1:0] read_popcount;
  logic [CountWidth-1:0] rt_popcount;

  always_comb begin
    dep_older_ok   = 1'b1;
    write_popcount = '0;
    read_popcount  = '0;
    rt_popcount    = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if ((dep[i] & ~older_o[i]) != '0) begin
        dep_older_ok = 1'b0;
      end
      write_popcount += CountWidth'(valid_q[i] && write_q[i]);
      read_popcount += CountWidth'(valid_q[i] && !write_q[i]);
      rt_popcount += CountWidth'(rt_entry[i]);
    end
  end

  // Row hits match the live table except in the cycle a row command is
  // still to be applied.
  logic row_hit_ok;

  always_comb begin
    logic [BANK_W-1:0] bank;
    row_hit_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      bank = bank_index(block_q[i].bg, block_q[i].bank);
      if (valid_q[i] && (row_hit_q[i] != (bank_open_i[bank] && (bank_row_i[bank] == block_q[i].row))))
      begin
        row_hit_ok = 1'b0;
      end
    end
  end

  `FY_ASSERT(a_row_hit_live, !row_cmd_i.valid |-> row_hit_ok, clk_i, rst_ni)
  `FY_ASSERT(a_dep_on_older, dep_older_ok, clk_i, rst_ni)
  `FY_ASSERT(a_forcing_valid, (forcing & ~valid_q) == '0, clk_i, rst_ni)
  `FY_ASSERT(a_write_count, write_count_q == write_popcount, clk_i, rst_ni)
  `FY_ASSERT(a_read_count, read_count_q == read_popcount, clk_i, rst_ni)
  `FY_ASSERT(a_rt_count, u_alloc.rt_count_q == rt_popcount, clk_i, rst_ni)
`endif
  // Events name valid entries in the state they require.
  logic [DEPTH-1:0] wdb_hit;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      wdb_hit[i] = wdb_rd_en_i && (wdb_rd_idx_i == QUEUE_IDX_W'(i));
    end
  end

  `FY_ASSERT(a_col_entry, col_valid_i |-> (col_hit & valid_q & eligible & ~issued_q) != '0, clk_i,
             rst_ni)
  `FY_ASSERT(a_done_entry, done_valid_i |-> (done_hit & valid_q & ~write_q & issued_q) != '0,
             clk_i, rst_ni)
  `FY_ASSERT(a_rearm_entry,
             rearm_valid_i |-> (rearm_hit & valid_q & ~write_q & issued_q & ~retried_q) != '0,
             clk_i, rst_ni)
  `FY_ASSERT(a_done_rearm_apart, (done_hit & rearm_hit) == '0, clk_i, rst_ni)
  `FY_ASSERT(a_wdb_with_write, wdb_rd_en_i |-> (wdb_hit & write_leave) != '0, clk_i, rst_ni)
  `FY_ASSERT(
      a_wdb_no_collision,
      !(adm_valid_i && adm_i.write && wdb_rd_en_i && (wdb_rd_idx_i[IdxWidth-1:0] == alloc_idx)),
      clk_i, rst_ni)
  `FY_ASSERT(a_write_col_reads_wdb, write_leave != '0 |-> wdb_rd_en_i, clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_adm_valid_known, adm_valid_i, clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_col_valid_known, col_valid_i, clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_done_valid_known, {done_valid_i, rearm_valid_i, wdb_rd_en_i}, clk_i, rst_ni)
  `FY_ASSERT(a_adm_known, adm_valid_i |-> !$isunknown({adm_i.write, adm_i.baddr}), clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_entry_known, entry_o, clk_i, rst_ni)

endmodule
