// Formal harness for request conservation in the command queue across a hold.
module fy_formal_mapq
  import fy_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  ctrl_cfg_t                                 cfg_i,
    input  logic                                      adm_valid_i,
    input  mem_req_t                                  adm_i,
    input  logic                                      adm_in_budget_i,
    input  logic                                      hold_i,
    input  logic                                      col_valid_i,
    input  logic         [QUEUE_IDX_W-1:0]            col_idx_i,
    input  logic                                      done_valid_i,
    input  logic         [QUEUE_IDX_W-1:0]            done_idx_i,
    input  logic                                      rearm_valid_i,
    input  logic         [QUEUE_IDX_W-1:0]            rearm_idx_i,
    input  row_cmd_t                                  row_cmd_i,
    input  logic         [  NUM_BANKS-1:0]            bank_open_i,
    input  logic         [  NUM_BANKS-1:0][ROW_W-1:0] bank_row_i,
    output logic                                      space_gen_o,
    output logic                                      space_rt_o,
    output queue_entry_t [      DEPTH-1:0]            entry_o
);

  // QUEUE
  // Write data plays no part here, so it is tied off. The scheduler reads the
  // write data buffer exactly when it picks a write. The row command and the
  // open-row table are left free, since row hits play no part either.
  mem_req_t                             adm;
  logic                                 wdb_rd_en;
  logic     [     DEPTH-1:0][DEPTH-1:0] older;
  logic     [ QUEUE_IDX_W:0]            write_count;
  logic     [ QUEUE_IDX_W:0]            read_count;
  logic                                 empty;
  logic     [AXI_DATA_W-1:0]            wdb_rd_data;
  logic     [AXI_STRB_W-1:0]            wdb_rd_strb;

  always_comb begin
    adm      = adm_i;
    adm.data = '0;
    adm.strb = '0;
  end

  assign wdb_rd_en = col_valid_i && entry_o[col_idx_i[$clog2(DEPTH)-1:0]].write;

  fy_mapq #(
      .DEPTH(DEPTH)
  ) u_mapq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .adm_valid_i    (adm_valid_i),
      .adm_i          (adm),
      .adm_in_budget_i(adm_in_budget_i),
      .space_gen_o    (space_gen_o),
      .space_rt_o     (space_rt_o),
      .spare_gen_o    (),
      .spare_rt_o     (),
      .entry_o        (entry_o),
      .older_o        (older),
      .write_count_o  (write_count),
      .read_count_o   (read_count),
      .empty_o        (empty),
      .col_valid_i    (col_valid_i),
      .col_idx_i      (col_idx_i),
      .done_valid_i   (done_valid_i),
      .done_idx_i     (done_idx_i),
      .rearm_valid_i  (rearm_valid_i),
      .rearm_idx_i    (rearm_idx_i),
      .wdb_rd_en_i    (wdb_rd_en),
      .wdb_rd_idx_i   (col_idx_i),
      .wdb_rd_data_o  (wdb_rd_data),
      .wdb_rd_strb_o  (wdb_rd_strb),
      .row_cmd_i      (row_cmd_i),
      .bank_open_i    (bank_open_i),
      .bank_row_i     (bank_row_i)
  );

  logic [DEPTH-1:0][DEPTH-1:0] dep;

  assign dep = u_mapq.dep;

  // EVENTS
  // An entry leaves on its WR pick, or on the completion of its read.
  logic [DEPTH-1:0] col_hit;
  logic [DEPTH-1:0] done_hit;
  logic [DEPTH-1:0] rearm_hit;
  logic [DEPTH-1:0] leave;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      col_hit[i]   = col_valid_i && (col_idx_i == QUEUE_IDX_W'(i));
      done_hit[i]  = done_valid_i && (done_idx_i == QUEUE_IDX_W'(i));
      rearm_hit[i] = rearm_valid_i && (rearm_idx_i == QUEUE_IDX_W'(i));
      leave[i]     = (col_hit[i] && entry_o[i].write) || done_hit[i];
    end
  end

  // LAST CYCLE
  typedef struct packed {
    logic                  write;
    logic [PORT_W-1:0]     port;
    logic [ROB_SLOT_W-1:0] slot;
    dram_addr_t            block;
  } kept_t;

  function automatic kept_t entry_kept(input queue_entry_t entry);
    kept_t kept;
    kept.write      = entry.write;
    kept.port       = entry.port;
    kept.slot       = entry.slot;
    kept.block.row  = entry.row;
    kept.block.bank = entry.bank;
    kept.block.bg   = entry.bg;
    kept.block.col  = entry.col;
    return kept;
  endfunction

  logic  [DEPTH-1:0] valid;
  logic  [DEPTH-1:0] issued;
  logic  [DEPTH-1:0] write;
  kept_t [DEPTH-1:0] kept;
  kept_t             adm_kept;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      valid[i]  = entry_o[i].valid;
      issued[i] = entry_o[i].issued;
      write[i]  = entry_o[i].write;
      kept[i]   = entry_kept(entry_o[i]);
    end
    adm_kept.write = adm_i.write;
    adm_kept.port  = adm_i.port;
    adm_kept.slot  = adm_i.slot;
    adm_kept.block = addr_decode(adm_i.baddr, cfg_i.hash_en);
  end

  logic                         init_q = 1'b1;
  logic                         past_q;
  logic                         space_rt_q;
  logic                         hash_q;
  logic                         adm_valid_q;
  kept_t                        adm_q;
  logic                         hold_q;
  logic  [DEPTH-1:0]            valid_q;
  logic  [DEPTH-1:0]            issued_q;
  logic  [DEPTH-1:0]            leave_q;
  logic  [DEPTH-1:0]            col_hit_q;
  logic  [DEPTH-1:0]            done_hit_q;
  logic  [DEPTH-1:0]            rearm_hit_q;
  kept_t [DEPTH-1:0]            kept_q;
  logic  [DEPTH-1:0][DEPTH-1:0] older_q;
  logic  [DEPTH-1:0][DEPTH-1:0] dep_q;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
    hash_q <= cfg_i.hash_en;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q      <= 1'b0;
      space_rt_q  <= 1'b0;
      adm_valid_q <= 1'b0;
      adm_q       <= '0;
      hold_q      <= 1'b0;
      valid_q     <= '0;
      issued_q    <= '0;
      leave_q     <= '0;
      col_hit_q   <= '0;
      done_hit_q  <= '0;
      rearm_hit_q <= '0;
      kept_q      <= '0;
      older_q     <= '0;
      dep_q       <= '0;
    end else begin
      past_q      <= 1'b1;
      space_rt_q  <= space_rt_o;
      adm_valid_q <= adm_valid_i;
      adm_q       <= adm_kept;
      hold_q      <= hold_i;
      leave_q     <= leave;
      col_hit_q   <= col_hit;
      done_hit_q  <= done_hit;
      rearm_hit_q <= rearm_hit;
      older_q     <= older;
      dep_q       <= dep;
      valid_q     <= valid;
      issued_q    <= issued;
      kept_q      <= kept;
    end
  end

  // INPUT CONSTRAINTS
  // These are the admission, scheduler and read-return contracts of the queue.
  always @(posedge clk_i) begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (cfg_i.hash_en == hash_q);
    end
    if (adm_valid_i) begin
      assume (space_rt_q);
    end
    if (hold_i) begin
      assume (!col_valid_i);
    end
    if (col_valid_i) begin
      assume (col_idx_i < QUEUE_IDX_W'(DEPTH));
      assume (entry_o[col_idx_i[$clog2(DEPTH)-1:0]].valid);
      assume (entry_o[col_idx_i[$clog2(DEPTH)-1:0]].eligible);
      assume (!entry_o[col_idx_i[$clog2(DEPTH)-1:0]].issued);
    end
    if (done_valid_i) begin
      assume (done_idx_i < QUEUE_IDX_W'(DEPTH));
      assume (entry_o[done_idx_i[$clog2(DEPTH)-1:0]].valid);
      assume (!entry_o[done_idx_i[$clog2(DEPTH)-1:0]].write);
      assume (entry_o[done_idx_i[$clog2(DEPTH)-1:0]].issued);
    end
    if (rearm_valid_i) begin
      assume (rearm_idx_i < QUEUE_IDX_W'(DEPTH));
      assume (entry_o[rearm_idx_i[$clog2(DEPTH)-1:0]].valid);
      assume (!entry_o[rearm_idx_i[$clog2(DEPTH)-1:0]].write);
      assume (entry_o[rearm_idx_i[$clog2(DEPTH)-1:0]].issued);
      assume (!entry_o[rearm_idx_i[$clog2(DEPTH)-1:0]].retried);
      assume (!(done_valid_i && (done_idx_i == rearm_idx_i)));
    end
  end

  // ADMISSION
  // Every admission fills exactly one free entry with the admitted request.
  logic [DEPTH-1:0] rose;
  logic [DEPTH-1:0] rose_match;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      rose[i] = !valid_q[i] && valid[i];
      rose_match[i] = rose[i] && (kept[i] == adm_q) && !entry_o[i].issued && !entry_o[i].retried;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && past_q) begin
      if (adm_valid_q) begin
        a_admit_one_entry : assert ((rose != '0) && ((rose & (rose - 1'b1)) == '0));
        a_admit_fields : assert (rose == rose_match);
      end else begin
        a_no_entry_from_nothing : assert (rose == '0);
      end
    end
  end

  // ENTRIES
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic issued_next;

    assign issued_next = (col_hit_q[i] && !kept_q[i].write) || (issued_q[i] && !rearm_hit_q[i]);

    always @(posedge clk_i) begin
      if (rst_ni && past_q && valid_q[i]) begin
        if (!leave_q[i]) begin
          a_entry_kept : assert (valid[i] && (kept[i] == kept_q[i]));
          a_issued_by_events : assert (entry_o[i].issued == issued_next);
        end else begin
          a_entry_leaves : assert (!entry_o[i].valid);
        end
        if (hold_q && !entry_o[i].valid) begin
          a_hold_only_reads_leave : assert (done_hit_q[i] && !kept_q[i].write);
        end
      end
    end

    // AGE AND DEPENDENCIES
    for (genvar j = 0; j < DEPTH; j++) begin : g_pair
      always @(posedge clk_i) begin
        if (rst_ni && past_q) begin
          if (valid_q[i] && valid_q[j] && !leave_q[i] && !leave_q[j]) begin
            a_age_kept : assert (older[i][j] == older_q[i][j]);
          end
          if (dep_q[i][j] && !dep[i][j]) begin
            a_dep_clear_on_leave : assert (leave_q[j]);
          end
          if (!dep_q[i][j] && dep[i][j]) begin
            a_dep_set_on_admit : assert (rose[i]);
          end
        end
      end
    end
  end

endmodule
