// Formal harness for the DRAM timing rules at the command slots of one channel.
module fy_formal_sched
  import fy_pkg::*;
  import fy_sched_pkg::*;
#(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned TABLE_W = TIMER_W,  // low bits of each table value left free
    parameter int unsigned BANK_A  = 0,        // the two banks in use, as {bg, bank}
    parameter int unsigned BANK_B  = 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  timing_t                                   timing_i,
    input  ctrl_cfg_t                                 cfg_i,
    input  port_cfg_t    [  MAX_PORTS-1:0]            port_cfg_i,
    input  queue_entry_t [      DEPTH-1:0]            entry_i,
    input  logic         [      DEPTH-1:0][DEPTH-1:0] older_i,
    input  logic         [  QUEUE_IDX_W:0]            write_count_i,
    input  logic                                      rt_wait_i,
    input  logic                                      ref_pending_i,
    input  logic                                      ref_urgent_i,
    input  logic                                      ref_pullin_i,
    input  logic         [     BANK_W-1:0]            ref_bank_i,
    input  logic                                      ref_all_i,
    input  logic                                      hold_i,
    input  logic                                      ref_hold_i,
    input  logic                                      inj_valid_i,
    input  phy_cmd_t                                  inj_cmd_i,
    output logic                                      col_valid_o,
    output logic         [QUEUE_IDX_W-1:0]            col_idx_o,
    output logic                                      inj_ready_o,
    output phy_cmd_t     [            1:0]            phy_cmd_o
);

  localparam int unsigned TrackedBanks = 2;
  localparam int unsigned FawDepth = 4;
  localparam logic [TIMER_W-1:0] TableMask = TIMER_W'((1 << TABLE_W) - 1);
  localparam logic [TIMER_W-1:0] SinceMax = (TABLE_W < TIMER_W) ? TIMER_W'(1 << TABLE_W) : '1;

  // Cycles since an event, held at the top once past every timing value.
  function automatic logic [TIMER_W-1:0] since_next(input logic [TIMER_W-1:0] count);
    return (count == SinceMax) ? SinceMax : count + 1'b1;
  endfunction

  function automatic logic [TIMER_W-1:0] at_least_one(input logic [TIMER_W-1:0] value);
    return (value == '0) ? TIMER_W'(1) : value;
  endfunction

  // TABLE
  // Each value keeps its low TABLE_W bits. Short windows let a bounded run
  // reach every rule many times over within its depth.
  timing_t timing;

  always_comb begin
    timing = timing_i;
    timing.t_rcd = timing_i.t_rcd & TableMask;
    timing.t_rp = timing_i.t_rp & TableMask;
    timing.t_ras = timing_i.t_ras & TableMask;
    timing.t_rtp = timing_i.t_rtp & TableMask;
    timing.t_wr = timing_i.t_wr & TableMask;
    timing.t_rrd = timing_i.t_rrd & TableMask;
    timing.t_faw = timing_i.t_faw & TableMask;
    timing.t_ccd_s = timing_i.t_ccd_s & TableMask;
    timing.t_ccd_l = timing_i.t_ccd_l & TableMask;
    timing.t_wtr = timing_i.t_wtr & TableMask;
    timing.t_rtw = timing_i.t_rtw & TableMask;
    timing.t_rfcpb = timing_i.t_rfcpb & TableMask;
    timing.t_rfcab = timing_i.t_rfcab & TableMask;
    timing.t_pbr2pbr = timing_i.t_pbr2pbr & TableMask;
    timing.t_mrw = timing_i.t_mrw & TableMask;
    timing.t_mrd = timing_i.t_mrd & TableMask;
    timing.t_xp = timing_i.t_xp & TableMask;
    timing.t_cke = timing_i.t_cke & TableMask;
    timing.t_xsr = timing_i.t_xsr & TableMask;
    timing.t_sr = timing_i.t_sr & TableMask;
  end

  // QUEUE ENTRIES
  // Bank bit 0 of an entry picks one of the two banks, and row bit 0 one of
  // two rows, which gives every hit and miss case at a far smaller pick. The
  // row-hit bit is the compare against last cycle's open-row table. That is
  // what the queue holds after its admission compare and the rewrite from
  // the broadcast row command, in the broadcast cycle included.
  localparam logic [BANK_W-1:0] BankA = BANK_W'(BANK_A);
  localparam logic [BANK_W-1:0] BankB = BANK_W'(BANK_B);

  queue_entry_t [DEPTH-1:0] entry;
  logic [BANK_W-1:0] ref_bank;
  logic [1:0] table_open_q;  // bank B, bank A
  logic [1:0][ROW_W-1:0] table_row_q;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entry[i] = entry_i[i];
      {entry[i].bg, entry[i].bank} = entry_i[i].bank[0] ? BankB : BankA;
      entry[i].row = ROW_W'(entry_i[i].row[0]);
      entry[i].bank_oh = NUM_BANKS'(1) << (entry_i[i].bank[0] ? BankB : BankA);
      entry[i].row_hit = table_open_q[entry_i[i].bank[0]] &&
          (table_row_q[entry_i[i].bank[0]] == entry[i].row);
    end
  end

  assign ref_bank = ref_bank_i[0] ? BankB : BankA;

  // SCHEDULER
  logic ref_done;
  logic refab_done;
  logic banks_idle;
  logic wdb_rd_en;
  logic [QUEUE_IDX_W-1:0] wdb_rd_idx;
  logic tag_valid;
  logic [QUEUE_IDX_W-1:0] tag_idx;
  logic phy_wr_valid;
  logic [AXI_DATA_W-1:0] phy_wr_data;
  logic [AXI_STRB_W-1:0] phy_wr_strb;
  row_cmd_t row_broadcast;
  logic [NUM_BANKS-1:0] bank_open;
  logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row;

  fy_sched #(
      .DEPTH(DEPTH)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .timing_i      (timing),
      .cfg_i         (cfg_i),
      .port_cfg_i    (port_cfg_i),
      .entry_i       (entry),
      .older_i       (older_i),
      .write_count_i (write_count_i),
      .rt_wait_i     (rt_wait_i),
      .col_valid_o   (col_valid_o),
      .col_idx_o     (col_idx_o),
      .wdb_rd_en_o   (wdb_rd_en),
      .wdb_rd_idx_o  (wdb_rd_idx),
      .wdb_rd_data_i ('0),
      .wdb_rd_strb_i ('0),
      .tag_valid_o   (tag_valid),
      .tag_idx_o     (tag_idx),
      .ref_pending_i (ref_pending_i),
      .ref_urgent_i  (ref_urgent_i),
      .ref_pullin_i  (ref_pullin_i),
      .ref_bank_i    (ref_bank),
      .ref_all_i     (ref_all_i),
      .ref_hold_i    (ref_hold_i),
      .ref_done_o    (ref_done),
      .refab_done_o  (refab_done),
      .hold_i        (hold_i),
      .inj_valid_i   (inj_valid_i),
      .inj_cmd_i     (inj_cmd_i),
      .inj_ready_o   (inj_ready_o),
      .banks_idle_o  (banks_idle),
      .phy_cmd_o     (phy_cmd_o),
      .phy_wr_valid_o(phy_wr_valid),
      .phy_wr_data_o (phy_wr_data),
      .phy_wr_strb_o (phy_wr_strb),
      .row_cmd_o     (row_broadcast),
      .bank_open_o   (bank_open),
      .bank_row_o    (bank_row)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_open_q <= '0;
      table_row_q  <= '0;
    end else begin
      table_open_q <= {bank_open[BankB], bank_open[BankA]};
      table_row_q  <= {bank_row[BankB], bank_row[BankA]};
    end
  end

  // COMMANDS SEEN AT THE SLOTS
  phy_cmd_t                                row_cmd;
  phy_cmd_t                                col_cmd;
  logic     [      BANK_W-1:0]             row_bank;
  logic     [      BANK_W-1:0]             col_bank;
  logic     [TrackedBanks-1:0][BANK_W-1:0] tracked;
  logic                                    act_any;
  logic                                    rd_any;
  logic                                    wr_any;
  logic                                    preab;
  logic                                    sre;
  logic                                    srx;
  logic     [TrackedBanks-1:0]             act;
  logic     [TrackedBanks-1:0]             pre;
  logic     [TrackedBanks-1:0]             close;
  logic     [TrackedBanks-1:0]             rd;
  logic     [TrackedBanks-1:0]             wr;
  logic     [TrackedBanks-1:0]             col;

  assign row_cmd  = phy_cmd_o[0];
  assign col_cmd  = phy_cmd_o[1];
  assign row_bank = bank_index(row_cmd.bg, row_cmd.bank);
  assign col_bank = bank_index(col_cmd.bg, col_cmd.bank);
  assign tracked  = {BankB, BankA};
  assign act_any  = row_cmd.cmd == CMD_ACT;
  assign preab    = row_cmd.cmd == CMD_PREAB;
  assign rd_any   = col_cmd.cmd == CMD_RD;
  assign wr_any   = col_cmd.cmd == CMD_WR;
  assign sre      = row_cmd.cmd == CMD_SRE;
  assign srx      = row_cmd.cmd == CMD_SRX;

  for (genvar k = 0; k < TrackedBanks; k++) begin : g_event
    assign act[k]   = act_any && (row_bank == tracked[k]);
    assign pre[k]   = (row_cmd.cmd == CMD_PRE) && (row_bank == tracked[k]);
    assign close[k] = pre[k] || preab;
    assign rd[k]    = rd_any && (col_bank == tracked[k]);
    assign wr[k]    = wr_any && (col_bank == tracked[k]);
    assign col[k]   = rd[k] || wr[k];
  end

  // SELF-REFRESH
  // The table may change only inside self-refresh, and a window that spans
  // it is not checked, because the old and new tables count different clocks.
  logic in_sr;
  logic in_sr_q;

  assign in_sr = sre || (in_sr_q && !srx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sr_q <= 1'b0;
    end else begin
      in_sr_q <= in_sr;
    end
  end

  // WINDOW COUNTERS
  logic [TrackedBanks-1:0]              open_q;
  logic [TrackedBanks-1:0][TIMER_W-1:0] since_act_q;
  logic [TrackedBanks-1:0][TIMER_W-1:0] since_close_q;
  logic [TrackedBanks-1:0][TIMER_W-1:0] since_rd_q;
  logic [TrackedBanks-1:0][TIMER_W-1:0] since_wr_q;
  logic [TrackedBanks-1:0][TIMER_W-1:0] since_col_q;
  logic [     TIMER_W-1:0]              since_act_any_q;
  logic [     TIMER_W-1:0]              since_rd_any_q;
  logic [     TIMER_W-1:0]              since_wr_any_q;
  logic [    FawDepth-1:0][TIMER_W-1:0] faw_q;  // newest ACT first

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= '0;
      since_act_q     <= {TrackedBanks{SinceMax}};
      since_close_q   <= {TrackedBanks{SinceMax}};
      since_rd_q      <= {TrackedBanks{SinceMax}};
      since_wr_q      <= {TrackedBanks{SinceMax}};
      since_col_q     <= {TrackedBanks{SinceMax}};
      since_act_any_q <= SinceMax;
      since_rd_any_q  <= SinceMax;
      since_wr_any_q  <= SinceMax;
      faw_q           <= {FawDepth{SinceMax}};
    end else if (sre) begin
      since_act_q     <= {TrackedBanks{SinceMax}};
      since_close_q   <= {TrackedBanks{SinceMax}};
      since_rd_q      <= {TrackedBanks{SinceMax}};
      since_wr_q      <= {TrackedBanks{SinceMax}};
      since_col_q     <= {TrackedBanks{SinceMax}};
      since_act_any_q <= SinceMax;
      since_rd_any_q  <= SinceMax;
      since_wr_any_q  <= SinceMax;
      faw_q           <= {FawDepth{SinceMax}};
    end else begin
      for (int k = 0; k < TrackedBanks; k++) begin
        if (act[k]) begin
          open_q[k] <= 1'b1;
        end else if (close[k]) begin
          open_q[k] <= 1'b0;
        end
        since_act_q[k]   <= act[k] ? TIMER_W'(1) : since_next(since_act_q[k]);
        since_close_q[k] <= close[k] ? TIMER_W'(1) : since_next(since_close_q[k]);
        since_rd_q[k]    <= rd[k] ? TIMER_W'(1) : since_next(since_rd_q[k]);
        since_wr_q[k]    <= wr[k] ? TIMER_W'(1) : since_next(since_wr_q[k]);
        since_col_q[k]   <= col[k] ? TIMER_W'(1) : since_next(since_col_q[k]);
      end
      since_act_any_q <= act_any ? TIMER_W'(1) : since_next(since_act_any_q);
      since_rd_any_q  <= rd_any ? TIMER_W'(1) : since_next(since_rd_any_q);
      since_wr_any_q  <= wr_any ? TIMER_W'(1) : since_next(since_wr_any_q);
      faw_q[0]        <= act_any ? TIMER_W'(1) : since_next(faw_q[0]);
      for (int s = 1; s < FawDepth; s++) begin
        faw_q[s] <= since_next(act_any ? faw_q[s-1] : faw_q[s]);
      end
    end
  end

  // INPUT CONSTRAINTS
  // The first cycle is in reset, and nothing else in the design starts from
  // an initial value.
  logic    init_q = 1'b1;
  timing_t timing_q;

  always @(posedge clk_i) begin
    init_q   <= 1'b0;
    timing_q <= timing_i;
  end

  always @(posedge clk_i) begin
    if (init_q) begin
      assume (!rst_ni);
    end

    // table
    if (rst_ni && !init_q && !in_sr) begin
      assume (timing_i == timing_q);
    end

    // queue entries, free in every cycle apart from a strict age order
    for (int i = 0; i < DEPTH; i++) begin
      if (entry_i[i].valid) begin
        assume (!(entry_i[i].issued && entry_i[i].write));
        assume (!older_i[i][i]);
      end
      for (int j = 0; j < DEPTH; j++) begin
        if (entry_i[i].valid && entry_i[j].valid && (i != j)) begin
          assume (older_i[i][j] != older_i[j][i]);
        end
        for (int m = 0; m < DEPTH; m++) begin
          if (entry_i[i].valid && entry_i[j].valid && entry_i[m].valid && older_i[i][j] &&
              older_i[j][m]) begin
            assume (older_i[i][m]);
          end
        end
      end
    end

    // refresh and sequencer
    if (inj_valid_i) begin
      assume (inj_cmd_i.cmd inside {CMD_PREAB, CMD_REFAB, CMD_MRW, CMD_PDE, CMD_PDX, CMD_SRE,
                                    CMD_SRX});
    end
  end

  // BANK RULES
  for (genvar k = 0; k < TrackedBanks; k++) begin : g_bank_check
    always @(posedge clk_i) begin
      if (rst_ni) begin
        if (act[k]) begin
          a_act_closed : assert (!open_q[k]);
          a_act_trp : assert (since_close_q[k] >= at_least_one(timing.t_rp));
        end
        if (col[k]) begin
          a_col_open : assert (open_q[k]);
          a_col_trcd : assert (since_act_q[k] >= at_least_one(timing.t_rcd));
        end
        if (pre[k]) begin
          a_pre_open : assert (open_q[k]);
        end
        if (close[k] && open_q[k]) begin
          a_pre_tras : assert (since_act_q[k] >= at_least_one(timing.t_ras));
          a_pre_trtp : assert (since_rd_q[k] >= at_least_one(timing.t_rtp));
          a_pre_twr : assert (since_wr_q[k] >= at_least_one(timing.t_wr));
        end
      end
    end
  end

  // CHANNEL RULES
  for (genvar k = 0; k < TrackedBanks; k++) begin : g_ccd_check
    for (genvar j = 0; j < TrackedBanks; j++) begin : g_from
      logic same_group;

      assign same_group = tracked[j][BANK_W-1-:BG_W] == tracked[k][BANK_W-1-:BG_W];

      always @(posedge clk_i) begin
        if (rst_ni && col[k]) begin
          a_col_tccd :
          assert (since_col_q[j] >= at_least_one(same_group ? timing.t_ccd_l : timing.t_ccd_s));
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (act_any) begin
        a_act_tracked : assert (act != '0);
        a_act_trrd : assert (since_act_any_q >= at_least_one(timing.t_rrd));
        a_act_tfaw : assert (faw_q[FawDepth-1] >= at_least_one(timing.t_faw));
      end
      if (rd_any) begin
        a_rd_twtr : assert (since_wr_any_q >= at_least_one(timing.t_wtr));
      end
      if (wr_any) begin
        a_wr_trtw : assert (since_rd_any_q >= at_least_one(timing.t_rtw));
      end
    end
  end

  // HOLD
  always @(posedge clk_i) begin
    if (rst_ni && hold_i) begin
      a_hold_no_column : assert (!col_valid_o);
    end
  end

endmodule
