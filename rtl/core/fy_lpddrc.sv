// Controller core shared by both variants: ports, admission, two channels, sequencer and registers.
module fy_lpddrc
  import fy_pkg::*;
#(
    parameter int unsigned NUM_PORTS = MAX_PORTS,
    parameter int unsigned RT_PORT = MAX_PORTS,  // MAX_PORTS means no real-time port
    parameter int unsigned DEPTH = QUEUE_DEPTH,
    parameter int unsigned APB_ADDR_W = 12,
    // Port sizes, the package values by default
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_READS = fy_pkg::MAX_READS,
    parameter int unsigned ROB_BANK_SLOTS = fy_pkg::ROB_BANK_SLOTS,
    parameter int unsigned CMD_FIFO_DEPTH = fy_port_pkg::CMD_FIFO_DEPTH,
    parameter int unsigned DATA_FIFO_DEPTH = fy_port_pkg::DATA_FIFO_DEPTH,
    parameter int unsigned READ_FIFO_DEPTH = fy_port_pkg::READ_FIFO_DEPTH
    /* verilator lint_on VARHIDDEN */
) (
    // CLOCKS AND RESETS
    input  logic                                        cclk_i,
    input  logic                                        cresetn_i,
    input  logic                                        pclk_i,
    input  logic                                        presetn_i,
    input  logic     [   NUM_PORTS-1:0]                 aclk_i,
    input  logic     [   NUM_PORTS-1:0]                 aresetn_i,
    // AXI PORTS
    input  logic     [   NUM_PORTS-1:0]                 aw_valid_i,
    output logic     [   NUM_PORTS-1:0]                 aw_ready_o,
    input  axi_aw_t  [   NUM_PORTS-1:0]                 aw_i,
    input  logic     [   NUM_PORTS-1:0]                 w_valid_i,
    output logic     [   NUM_PORTS-1:0]                 w_ready_o,
    input  axi_w_t   [   NUM_PORTS-1:0]                 w_i,
    output logic     [   NUM_PORTS-1:0]                 b_valid_o,
    input  logic     [   NUM_PORTS-1:0]                 b_ready_i,
    output axi_b_t   [   NUM_PORTS-1:0]                 b_o,
    input  logic     [   NUM_PORTS-1:0]                 ar_valid_i,
    output logic     [   NUM_PORTS-1:0]                 ar_ready_o,
    input  axi_ar_t  [   NUM_PORTS-1:0]                 ar_i,
    output logic     [   NUM_PORTS-1:0]                 r_valid_o,
    input  logic     [   NUM_PORTS-1:0]                 r_ready_i,
    output axi_r_t   [   NUM_PORTS-1:0]                 r_o,
    input  logic     [             7:0]                 rt_level_i,
    // APB
    input  logic                                        psel_i,
    input  logic                                        penable_i,
    input  logic                                        pwrite_i,
    input  logic     [  APB_ADDR_W-1:0]                 paddr_i,
    input  logic     [            31:0]                 pwdata_i,
    input  logic     [             3:0]                 pstrb_i,
    input  logic     [             2:0]                 pprot_i,
    output logic     [            31:0]                 prdata_o,
    output logic                                        pready_o,
    output logic                                        pslverr_o,
    output logic                                        irq_o,
    // PHY COMMAND AND DATA
    output phy_cmd_t [NUM_CHANNELS-1:0][           1:0] phy_cmd_o,
    output logic     [NUM_CHANNELS-1:0]                 phy_wr_valid_o,
    output logic     [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] phy_wr_data_o,
    output logic     [NUM_CHANNELS-1:0][AXI_STRB_W-1:0] phy_wr_strb_o,
    input  logic     [NUM_CHANNELS-1:0]                 phy_rd_valid_i,
    input  logic     [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] phy_rd_data_i,
    input  logic     [NUM_CHANNELS-1:0]                 phy_rd_err_i,
    // PHY AND CLOCK GENERATOR HANDSHAKES
    output logic     [NUM_CHANNELS-1:0]                 phy_req_o,
    output phy_req_e                                    phy_req_type_o,
    output logic     [        SP_W-1:0]                 phy_req_sp_o,
    input  logic     [NUM_CHANNELS-1:0]                 phy_ack_i,
    output logic                                        clk_req_o,
    output logic     [        SP_W-1:0]                 clk_sp_o,
    output logic                                        clk_stop_o,
    input  logic                                        clk_ack_i,
    output logic                                        wake_o
);

  `include "fy_assert.svh"

  // A third of the queue, 16 entries at full size, holds every request of a
  // 16-beat real-time read on one channel, so PAGE.RT_RESERVE never goes below it.
  localparam int unsigned RtReserveMin = (RT_PORT < NUM_PORTS) ? DEPTH / 3 : 0;

  // RESETS
  logic crst_n;
  logic prst_n;

  fy_reset_sync u_crst_sync (
      .clk_i (cclk_i),
      .rst_ni(cresetn_i),
      .rst_no(crst_n)
  );

  fy_reset_sync u_prst_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .rst_no(prst_n)
  );

  // CONFIGURATION AND SEQUENCER WIRES
  ctrl_cfg_t                                         cfg;
  port_cfg_t    [   MAX_PORTS-1:0]                   port_cfg;
  port_cfg_t    [   NUM_PORTS-1:0]                   port_cfg_used;
  logic                                              sw_cmd_valid;
  sw_cmd_t                                           sw_cmd;
  logic                                              table_req;
  logic         [        SP_W-1:0]                   table_sp;
  logic                                              table_valid;
  timing_t                                           table_timing;
  mrw_table_t                                        table_mrw;
  timing_t                                           timing;
  logic         [        SP_W-1:0]                   cur_sp;
  logic                                              ctrl_ready;
  logic                                              admit_stop;
  logic                                              hold;
  logic                                              ref_settle;
  logic                                              ref_hold;
  logic         [             4:0]                   ref_level;
  logic                                              self_refresh;
  logic                                              switch_busy;
  logic                                              self_refresh_state;
  logic         [NUM_CHANNELS-1:0]                   power_down;
  logic                                              wm_timeout;
  logic                                              switch_refused;
  ctrl_event_t                                       ctrl_event;
  ctrl_status_t                                      status;
  logic                                              regs_wake;
  logic                                              sr_wake;
  logic                                              status_busy;

  // PORT WIRES
  logic         [   NUM_PORTS-1:0][NUM_CHANNELS-1:0] req_valid;
  logic         [   NUM_PORTS-1:0][NUM_CHANNELS-1:0] req_ready;
  mem_req_t     [   NUM_PORTS-1:0][NUM_CHANNELS-1:0] req;
  logic         [   NUM_PORTS-1:0][NUM_CHANNELS-1:0] port_rob_wr_valid;
  logic         [   NUM_PORTS-1:0]                   port_active;
  logic         [   NUM_PORTS-1:0]                   port_idle;
  logic         [   NUM_PORTS-1:0]                   port_reset_wake;
  logic         [   NUM_PORTS-1:0]                   port_reset_busy;

  // CHANNEL WIRES
  logic         [NUM_CHANNELS-1:0]                   space_gen;
  logic         [NUM_CHANNELS-1:0]                   space_rt;
  logic         [NUM_CHANNELS-1:0]                   spare_gen;
  logic         [NUM_CHANNELS-1:0]                   spare_rt;
  logic         [NUM_CHANNELS-1:0]                   adm_valid;
  mem_req_t     [NUM_CHANNELS-1:0]                   adm;
  logic         [NUM_CHANNELS-1:0]                   adm_in_budget;
  logic         [NUM_CHANNELS-1:0]                   rt_wait;
  logic         [NUM_CHANNELS-1:0]                   inj_valid;
  phy_cmd_t     [NUM_CHANNELS-1:0]                   inj_cmd;
  logic         [NUM_CHANNELS-1:0]                   inj_ready;
  logic         [NUM_CHANNELS-1:0]                   q_empty;
  logic         [NUM_CHANNELS-1:0]                   inflight;
  logic         [NUM_CHANNELS-1:0]                   banks_idle;
  logic         [NUM_CHANNELS-1:0]                   ref_settled;
  logic         [NUM_CHANNELS-1:0]                   ref_due;
  logic         [NUM_CHANNELS-1:0]                   step_down;
  logic         [NUM_CHANNELS-1:0]                   err_at_floor;
  logic         [NUM_CHANNELS-1:0]                   rob_wr_valid;
  rob_wr_t      [NUM_CHANNELS-1:0]                   rob_wr;
  logic         [NUM_CHANNELS-1:0][            15:0] err_count;
  logic         [NUM_CHANNELS-1:0][            31:0] err_total;

  // PORT COUNTER AND PORT-CLOCK CONFIGURATION WIRES
  logic         [   NUM_PORTS-1:0]                   port_arst_n;
  port_stats_t  [   NUM_PORTS-1:0]                   port_stats;
  logic         [   NUM_PORTS-1:0]                   stats_clear;
  port_acfg_t   [   NUM_PORTS-1:0]                   port_acfg;

  // PORT CONFIGURATION

  // Ports the variant lacks see zero, which no queue entry can name.

  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_port_cfg

    if (p < NUM_PORTS) begin : g_used

      assign port_cfg[p] = port_cfg_used[p];

    end else begin : g_absent

      assign port_cfg[p] = '0;

    end

  end


  // PORTS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam bit IsRt = (p == RT_PORT);

    logic arst_n;

    fy_reset_sync u_arst_sync (
        .clk_i (aclk_i[p]),
        .rst_ni(aresetn_i[p]),
        .rst_no(arst_n)
    );

    assign port_arst_n[p] = arst_n;


    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_rob_sel
      assign port_rob_wr_valid[p][c] = rob_wr_valid[c] && (rob_wr[c].port == PORT_W'(p));
    end

    fy_port #(
        .PORT_ID        (p),
        .READ_ONLY      (IsRt),
        .USE_ARUSER     (IsRt),
        .MAX_READS      (MAX_READS),
        .ROB_BANK_SLOTS (ROB_BANK_SLOTS),
        .CMD_FIFO_DEPTH (CMD_FIFO_DEPTH),
        .DATA_FIFO_DEPTH(DATA_FIFO_DEPTH),
        .READ_FIFO_DEPTH(READ_FIFO_DEPTH)
    ) u_port (
        .aclk_i        (aclk_i[p]),
        .arst_ni       (arst_n),
        .aw_valid_i    (aw_valid_i[p]),
        .aw_ready_o    (aw_ready_o[p]),
        .aw_i          (aw_i[p]),
        .w_valid_i     (w_valid_i[p]),
        .w_ready_o     (w_ready_o[p]),
        .w_i           (w_i[p]),
        .b_valid_o     (b_valid_o[p]),
        .b_ready_i     (b_ready_i[p]),
        .b_o           (b_o[p]),
        .ar_valid_i    (ar_valid_i[p]),
        .ar_ready_o    (ar_ready_o[p]),
        .ar_i          (ar_i[p]),
        .r_valid_o     (r_valid_o[p]),
        .r_ready_i     (r_ready_i[p]),
        .r_o           (r_o[p]),
        .active_o      (port_active[p]),
        .acfg_i        (port_acfg[p]),
        .stats_clear_i (stats_clear[p]),
        .stats_o       (port_stats[p]),
        .cclk_i        (cclk_i),
        .crst_ni       (crst_n),
        .ctrl_ready_i  (ctrl_ready),
        .cfg_i         (port_cfg_used[p]),
        .req_valid_o   (req_valid[p]),
        .req_ready_i   (req_ready[p]),
        .req_o         (req[p]),
        .rob_wr_valid_i(port_rob_wr_valid[p]),
        .rob_wr_i      (rob_wr),
        .idle_o        (port_idle[p]),
        .reset_wake_o  (port_reset_wake[p]),
        .reset_busy_o  (port_reset_busy[p])
    );
  end

  // ADMISSION
  fy_qos #(
      .NUM_PORTS(NUM_PORTS),
      .RT_PORT  (RT_PORT)
  ) u_qos (
      .clk_i          (cclk_i),
      .rst_ni         (crst_n),
      .cfg_i          (cfg),
      .port_cfg_i     (port_cfg_used),
      .stop_i         (admit_stop),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .space_gen_i    (space_gen),
      .space_rt_i     (space_rt),
      .spare_gen_i    (spare_gen),
      .spare_rt_i     (spare_rt),
      .adm_valid_o    (adm_valid),
      .adm_o          (adm),
      .adm_in_budget_o(adm_in_budget),
      .rt_wait_o      (rt_wait)
  );

  // CHANNELS
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    queue_entry_t [      DEPTH-1:0]            entry;
    logic         [      DEPTH-1:0][DEPTH-1:0] older;
    logic         [  QUEUE_IDX_W:0]            write_count;
    // verilator lint_off UNUSEDSIGNAL
    logic         [  QUEUE_IDX_W:0]            read_count;  // spare queue status
    // verilator lint_on UNUSEDSIGNAL
    logic                                      col_valid;
    logic         [QUEUE_IDX_W-1:0]            col_idx;
    logic                                      done_valid;
    logic         [QUEUE_IDX_W-1:0]            done_idx;
    logic                                      rearm_valid;
    logic         [QUEUE_IDX_W-1:0]            rearm_idx;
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
    logic                                      ref_done;
    logic                                      refab_done;
    row_cmd_t                                  row_cmd;
    logic         [  NUM_BANKS-1:0]            bank_open;
    logic         [  NUM_BANKS-1:0][ROW_W-1:0] bank_row;

    assign ref_due[c] = ref_pending;

    fy_mapq #(
        .DEPTH  (DEPTH),
        .RT_PORT(RT_PORT)
    ) u_mapq (
        .clk_i          (cclk_i),
        .rst_ni         (crst_n),
        .cfg_i          (cfg),
        .adm_valid_i    (adm_valid[c]),
        .adm_i          (adm[c]),
        .adm_in_budget_i(adm_in_budget[c]),
        .space_gen_o    (space_gen[c]),
        .space_rt_o     (space_rt[c]),
        .spare_gen_o    (spare_gen[c]),
        .spare_rt_o     (spare_rt[c]),
        .entry_o        (entry),
        .older_o        (older),
        .write_count_o  (write_count),
        .read_count_o   (read_count),
        .empty_o        (q_empty[c]),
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

    fy_sched #(
        .DEPTH(DEPTH)
    ) u_sched (
        .clk_i         (cclk_i),
        .rst_ni        (crst_n),
        .timing_i      (timing),
        .cfg_i         (cfg),
        .port_cfg_i    (port_cfg),
        .entry_i       (entry),
        .older_i       (older),
        .write_count_i (write_count),
        .rt_wait_i     (rt_wait[c]),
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
        .inj_valid_i   (inj_valid[c]),
        .inj_cmd_i     (inj_cmd[c]),
        .inj_ready_o   (inj_ready[c]),
        .banks_idle_o  (banks_idle[c]),
        .phy_cmd_o     (phy_cmd_o[c]),
        .phy_wr_valid_o(phy_wr_valid_o[c]),
        .phy_wr_data_o (phy_wr_data_o[c]),
        .phy_wr_strb_o (phy_wr_strb_o[c]),
        .row_cmd_o     (row_cmd),
        .bank_open_o   (bank_open),
        .bank_row_o    (bank_row)
    );

    fy_refresh u_refresh (
        .clk_i         (cclk_i),
        .rst_ni        (crst_n),
        .timing_i      (timing),
        .enable_i      (cfg.refresh_en && ctrl_ready),
        .pending_o     (ref_pending),
        .urgent_o      (ref_urgent),
        .pullin_o      (ref_pullin),
        .bank_o        (ref_bank),
        .all_o         (ref_all),
        .done_i        (ref_done),
        .refab_done_i  (refab_done),
        .settle_level_i(ref_level),
        .settle_i      (ref_settle),
        .hold_i        (ref_hold),
        .settled_o     (ref_settled[c]),
        .self_refresh_i(self_refresh)
    );

    fy_rdret #(
        .DEPTH(DEPTH)
    ) u_rdret (
        .clk_i         (cclk_i),
        .rst_ni        (crst_n),
        .cfg_i         (cfg),
        .cur_sp_i      (cur_sp),
        .tag_valid_i   (tag_valid),
        .tag_idx_i     (tag_idx),
        .entry_i       (entry),
        .phy_rd_valid_i(phy_rd_valid_i[c]),
        .phy_rd_data_i (phy_rd_data_i[c]),
        .phy_rd_err_i  (phy_rd_err_i[c]),
        .done_valid_o  (done_valid),
        .done_idx_o    (done_idx),
        .rearm_valid_o (rearm_valid),
        .rearm_idx_o   (rearm_idx),
        .rob_wr_valid_o(rob_wr_valid[c]),
        .rob_wr_o      (rob_wr[c]),
        .inflight_o    (inflight[c]),
        .step_down_o   (step_down[c]),
        .err_at_floor_o(err_at_floor[c]),
        .err_count_o   (err_count[c]),
        .err_total_o   (err_total[c])
    );
  end

  // SEQUENCER
  logic       rt_idle;
  logic [7:0] rt_level;

  if (RT_PORT < NUM_PORTS) begin : g_rt_level
    // The word is stable between updates, so neither strobe is needed.
    // verilator lint_off UNUSEDSIGNAL
    logic level_ready;
    logic level_update;
    // verilator lint_on UNUSEDSIGNAL
    logic rt_active;

    // The cclk-side idle flag can rise between requests while AXI reads are
    // still open, so the watermark wait takes the aclk activity flag instead.
    // That flag is low in the port reset as well.
    fy_sync #(
        .WIDTH(1)
    ) u_rt_active_sync (
        .clk_i (cclk_i),
        .rst_ni(crst_n),
        .d_i   (port_active[RT_PORT]),
        .q_o   (rt_active)
    );

    assign rt_idle = !rt_active;

    // The level is sampled as a whole word, so no bit of a changing value is torn.
    fy_cdc_handshake #(
        .WIDTH(8)
    ) u_rt_level_cdc (
        .src_clk_i  (aclk_i[RT_PORT]),
        .src_rst_ni (g_port[RT_PORT].arst_n),
        .src_valid_i(1'b1),
        .src_ready_o(level_ready),
        .src_data_i (rt_level_i),
        .dst_clk_i  (cclk_i),
        .dst_rst_ni (crst_n),
        .dst_valid_o(level_update),
        .dst_data_o (rt_level)
    );
  end else begin : g_no_rt_level
    // verilator lint_off UNUSEDSIGNAL
    logic unused_level;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_level = ^rt_level_i;
    assign rt_idle = 1'b1;
    assign rt_level = '0;
  end

  fy_fsw u_fsw (
      .clk_i               (cclk_i),
      .rst_ni              (crst_n),
      .cfg_i               (cfg),
      .sw_cmd_valid_i      (sw_cmd_valid),
      .sw_cmd_i            (sw_cmd),
      .table_req_o         (table_req),
      .table_sp_o          (table_sp),
      .table_valid_i       (table_valid),
      .table_timing_i      (table_timing),
      .table_mrw_i         (table_mrw),
      .timing_o            (timing),
      .cur_sp_o            (cur_sp),
      .ctrl_ready_o        (ctrl_ready),
      .admit_stop_o        (admit_stop),
      .hold_o              (hold),
      .inj_valid_o         (inj_valid),
      .inj_cmd_o           (inj_cmd),
      .inj_ready_i         (inj_ready),
      .q_empty_i           (q_empty),
      .inflight_i          (inflight),
      .banks_idle_i        (banks_idle),
      .ports_idle_i        (&port_idle),
      .port_reset_busy_i   (|port_reset_busy),
      .status_busy_i       (status_busy),
      .ref_settle_o        (ref_settle),
      .ref_level_o         (ref_level),
      .ref_hold_o          (ref_hold),
      .ref_settled_i       (ref_settled),
      .ref_due_i           (ref_due),
      .self_refresh_o      (self_refresh),
      .step_down_i         (step_down),
      .rt_present_i        (RT_PORT < NUM_PORTS),
      .rt_idle_i           (rt_idle),
      .rt_level_i          (rt_level),
      .clk_req_o           (clk_req_o),
      .clk_sp_o            (clk_sp_o),
      .clk_stop_o          (clk_stop_o),
      .clk_ack_i           (clk_ack_i),
      .sr_wake_o           (sr_wake),
      .phy_req_o           (phy_req_o),
      .phy_req_type_o      (phy_req_type_o),
      .phy_req_sp_o        (phy_req_sp_o),
      .phy_ack_i           (phy_ack_i),
      .switch_busy_o       (switch_busy),
      .self_refresh_state_o(self_refresh_state),
      .power_down_o        (power_down),
      .wm_timeout_o        (wm_timeout),
      .switch_refused_o    (switch_refused),
      .event_o             (ctrl_event)
  );

  // STATUS
  always_comb begin
    status                = '0;
    status.cur_sp         = cur_sp;
    status.init_done      = ctrl_ready;
    status.switch_busy    = switch_busy;
    status.self_refresh   = self_refresh_state;
    status.power_down     = power_down;
    status.wm_timeout     = wm_timeout;
    status.switch_refused = switch_refused;
    status.err_at_floor   = |err_at_floor;
    status.err_count_ch0  = err_count[0];
    status.err_count_ch1  = err_count[1];
    status.err_total_ch0  = err_total[0];
    status.err_total_ch1  = err_total[1];
  end

  // REGISTERS
  fy_regs #(
      .NUM_PORTS     (NUM_PORTS),
      .APB_ADDR_W    (APB_ADDR_W),
      .RT_RESERVE_MIN(RtReserveMin)
  ) u_regs (
      .pclk_i        (pclk_i),
      .prst_ni       (prst_n),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o),
      .wake_o        (regs_wake),
      .cclk_i        (cclk_i),
      .crst_ni       (crst_n),
      .cfg_o         (cfg),
      .port_cfg_o    (port_cfg_used),
      .sw_cmd_valid_o(sw_cmd_valid),
      .sw_cmd_o      (sw_cmd),
      .table_req_i   (table_req),
      .table_sp_i    (table_sp),
      .table_valid_o (table_valid),
      .table_timing_o(table_timing),
      .table_mrw_o   (table_mrw),
      .status_i      (status),
      .event_i       (ctrl_event),
      .status_busy_o (status_busy),
      .aclk_i        (aclk_i),
      .arst_ni       (port_arst_n),
      .port_stats_i  (port_stats),
      .stats_clear_o (stats_clear),
      .port_acfg_o   (port_acfg)
  );

  // WAKE
  // Set while the cclk side is in reset, so the clock generator runs cclk
  // long enough for the synchronized release to happen. A port whose reset
  // handshake waits on its cclk half asks for the clock in the same way, and
  // so does the sequencer while it holds a reason to leave self-refresh.
  logic reset_wake_q;

  always_ff @(posedge cclk_i or negedge crst_n) begin
    if (!crst_n) begin
      reset_wake_q <= 1'b1;
    end else begin
      reset_wake_q <= 1'b0;
    end
  end

  assign wake_o = (|port_active) || regs_wake || reset_wake_q || (|port_reset_wake) || sr_wake;

  // ASSERTIONS
  `FY_ASSERT(
      a_phy_slot_roles,
      !(phy_cmd_o[0][0].cmd inside {CMD_RD, CMD_WR}) && !(phy_cmd_o[1][0].cmd inside {CMD_RD, CMD_WR}),
      cclk_i, crst_n)

  // COVER POINTS
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_cover
    `FY_COVER(c_switch_ref_limit_wr_high,
              switch_busy && !ref_settle && g_channel[c].ref_urgent &&
              (g_channel[c].write_count >= {1'b0, cfg.wr_high}),
              cclk_i, crst_n)
    `FY_COVER(c_rderr_last_read_switch,
              switch_busy && admit_stop && phy_rd_err_i[c] &&
              (g_channel[c].read_count == (QUEUE_IDX_W + 1)'(1)),
              cclk_i, crst_n)
  end

`ifndef SYNTHESIS
  // A real-time read waits on a write of a port that is over its budget.
  function automatic logic rt_behind_over_budget(input queue_entry_t [DEPTH-1:0] entry,
                                                 input logic [DEPTH-1:0][DEPTH-1:0] dep,
                                                 input logic [NUM_PORTS-1:0] in_budget);
    logic found;

    found = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        found |= entry[i].valid && !entry[i].write && (entry[i].port == PORT_W'(RT_PORT)) &&
            dep[i][j] && entry[j].write && !in_budget[entry[j].port];
      end
    end
    return found;
  endfunction
`endif

  if (RT_PORT < NUM_PORTS) begin : g_rt_cover
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_rt_channel
      `FY_COVER(c_rt_read_behind_over_budget, rt_behind_over_budget(
                g_channel[c].entry, g_channel[c].u_mapq.dep, u_qos.in_budget), cclk_i, crst_n)
    end
  end

endmodule
