// AXI4 slave port: front in aclk, burst split, region check and ROB in cclk.
module fy_port
  import fy_pkg::*;
  import fy_port_pkg::*;
#(
    parameter int unsigned PORT_ID = 0,
    parameter bit READ_ONLY = 1'b0,  // no write channels
    parameter bit USE_ARUSER = 1'b0,  // deadline from ARUSER
    // The package sizes are the defaults.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_READS = fy_pkg::MAX_READS,  // outstanding AR
    parameter int unsigned ROB_BANK_SLOTS = fy_pkg::ROB_BANK_SLOTS,  // per channel bank
    parameter int unsigned CMD_FIFO_DEPTH = fy_port_pkg::CMD_FIFO_DEPTH,  // AR, AW and B crossings
    parameter int unsigned DATA_FIFO_DEPTH = fy_port_pkg::DATA_FIFO_DEPTH,  // W and R crossings
    parameter int unsigned READ_FIFO_DEPTH = fy_port_pkg::READ_FIFO_DEPTH  // reads per channel
    /* verilator lint_on VARHIDDEN */
) (
    // AXI SIDE
    input  logic                           aclk_i,
    input  logic                           arst_ni,
    input  logic                           aw_valid_i,
    output logic                           aw_ready_o,
    input  axi_aw_t                        aw_i,
    input  logic                           w_valid_i,
    output logic                           w_ready_o,
    input  axi_w_t                         w_i,
    output logic                           b_valid_o,
    input  logic                           b_ready_i,
    output axi_b_t                         b_o,
    input  logic                           ar_valid_i,
    output logic                           ar_ready_o,
    input  axi_ar_t                        ar_i,
    output logic                           r_valid_o,
    input  logic                           r_ready_i,
    output axi_r_t                         r_o,
    output logic                           active_o,
    input  port_acfg_t                     acfg_i,
    input  logic                           stats_clear_i,
    output port_stats_t                    stats_o,
    // CONTROLLER SIDE
    input  logic                           cclk_i,
    input  logic                           crst_ni,
    input  logic                           ctrl_ready_i,
    input  port_cfg_t                      cfg_i,
    output logic        [NUM_CHANNELS-1:0] req_valid_o,
    input  logic        [NUM_CHANNELS-1:0] req_ready_i,
    output mem_req_t    [NUM_CHANNELS-1:0] req_o,
    input  logic        [NUM_CHANNELS-1:0] rob_wr_valid_i,
    input  rob_wr_t     [NUM_CHANNELS-1:0] rob_wr_i,
    output logic                           idle_o,
    // RESET HANDSHAKE
    output logic                           reset_wake_o,    // aclk
    output logic                           reset_busy_o     // cclk
);

  `include "fy_assert.svh"

  // SIZES
  localparam int unsigned TagWidth = $clog2(MAX_READS);
  localparam int unsigned SlotWidth = $clog2(ROB_BANK_SLOTS);
  localparam int unsigned CmdLevelWidth = $clog2(CMD_FIFO_DEPTH) + 1;
  localparam int unsigned DataLevelWidth = $clog2(DATA_FIFO_DEPTH) + 1;
  localparam int unsigned InflightW = $clog2(ROB_BANK_SLOTS + 1);

  // Tags and slots wrap around their counters, and a slot must fit the
  // controller's slot field.
  if (MAX_READS < 2 || (MAX_READS & (MAX_READS - 1)) != 0) begin : g_reads_check
    $error("fy_port: MAX_READS must be a power of two, at least 2");
  end
  if (ROB_BANK_SLOTS < 2 || (ROB_BANK_SLOTS & (ROB_BANK_SLOTS - 1)) != 0
      || ROB_BANK_SLOTS > (1 << ROB_SLOT_W)) begin : g_slots_check
    $error("fy_port: ROB_BANK_SLOTS must be a power of two from 2 to 2**ROB_SLOT_W");
  end

  // CROSSING WORDS
  typedef struct packed {
    logic [TagWidth-1:0] tag;
    axi_ar_t             ar;
  } port_ar_t;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    axi_r_t              r;
  } port_r_t;

  typedef struct packed {
    logic [BURST_ADDR_W-1:0] baddr;
    logic [SlotWidth-1:0]    slot;
    logic [DEADLINE_W-1:0]   deadline;
  } read_req_t;

  // RESETS
  // Resets reach the crossings only through the handshake. a_rst_n and
  // c_rst_n reset the two sides of every crossing, b_rst_n the rest of the
  // cclk half, which also falls with the controller reset as fy_qos does and
  // is released only after the crossings have been reset.
  // The front and the counters stay in the port reset, and the reads in
  // flight in the controller reset.
  logic a_rst_n;
  logic c_rst_n;
  logic b_rst_n;
  logic link;
  logic c_open;
  logic c_busy;
  logic offer_held;

  fy_port_reset u_reset (
      .aclk_i        (aclk_i),
      .arst_ni       (arst_ni),
      .a_link_rst_no (a_rst_n),
      .a_open_o      (link),
      .a_wake_o      (reset_wake_o),
      .cclk_i        (cclk_i),
      .crst_ni       (crst_ni),
      .c_offer_held_i(offer_held),
      .c_link_rst_no (c_rst_n),
      .c_back_rst_no (b_rst_n),
      .c_open_o      (c_open),
      .c_busy_o      (c_busy)
  );

  assign reset_busy_o = c_busy;

  // BACK END STATE TO ACLK
  logic back_up_q;
  logic up;

  fy_sync #(
      .WIDTH(1)
  ) u_up_sync (
      .clk_i (aclk_i),
      .rst_ni(a_rst_n),
      .d_i   (back_up_q),
      .q_o   (up)
  );

  // FRONT
  logic                          ar_push;
  port_ar_t                      ar_front;
  logic     [ CmdLevelWidth-1:0] ar_level;
  // The write crossings are left unused in the read-only variant.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          aw_push;
  axi_aw_t                       aw_front;
  logic     [ CmdLevelWidth-1:0] aw_level;
  logic                          w_push;
  port_w_t                       w_front;
  logic     [DataLevelWidth-1:0] w_level;
  logic                          b_front_valid;
  logic                          b_front_pop;
  /* verilator lint_on UNUSEDSIGNAL */
  axi_b_t                        b_front;
  logic                          r_front_valid;
  logic                          r_front_pop;
  port_r_t                       r_front;
  logic                          r_load;
  logic     [      TagWidth-1:0] r_load_tag;
  logic     [    AXI_SIZE_W-1:0] w_size;

  fy_port_front #(
      .READ_ONLY      (READ_ONLY),
      .MAX_READS      (MAX_READS),
      .CMD_FIFO_DEPTH (CMD_FIFO_DEPTH),
      .DATA_FIFO_DEPTH(DATA_FIFO_DEPTH)
  ) u_front (
      .aclk_i      (aclk_i),
      .arst_ni     (arst_ni),
      .aw_valid_i  (aw_valid_i),
      .aw_ready_o  (aw_ready_o),
      .aw_i        (aw_i),
      .w_valid_i   (w_valid_i),
      .w_ready_o   (w_ready_o),
      .w_i         (w_i),
      .b_valid_o   (b_valid_o),
      .b_ready_i   (b_ready_i),
      .b_o         (b_o),
      .ar_valid_i  (ar_valid_i),
      .ar_ready_o  (ar_ready_o),
      .ar_i        (ar_i),
      .r_valid_o   (r_valid_o),
      .r_ready_i   (r_ready_i),
      .r_o         (r_o),
      .active_o    (active_o),
      .rt_limit_i  (acfg_i.rt_limit),
      .r_load_o    (r_load),
      .r_load_tag_o(r_load_tag),
      .w_size_o    (w_size),
      .link_i      (link),
      .up_i        (up),
      .ar_push_o   (ar_push),
      .ar_tag_o    (ar_front.tag),
      .ar_o        (ar_front.ar),
      .ar_level_i  (ar_level),
      .aw_push_o   (aw_push),
      .aw_o        (aw_front),
      .aw_level_i  (aw_level),
      .w_push_o    (w_push),
      .w_o         (w_front),
      .w_level_i   (w_level),
      .b_valid_i   (b_front_valid),
      .b_pop_o     (b_front_pop),
      .b_i         (b_front),
      .r_valid_i   (r_front_valid),
      .r_pop_o     (r_front_pop),
      .r_tag_i     (r_front.tag),
      .r_i         (r_front.r)
  );

  // COUNTERS
  fy_port_stats #(
      .MAX_READS(MAX_READS)
  ) u_stats (
      .aclk_i      (aclk_i),
      .arst_ni     (arst_ni),
      .ar_fire_i   (ar_push),
      .ar_tag_i    (ar_front.tag),
      .ar_size_i   (ar_front.ar.size),
      .r_load_i    (r_load),
      .r_load_tag_i(r_load_tag),
      .r_fire_i    (r_valid_o && r_ready_i),
      .r_last_i    (r_o.last),
      .w_fire_i    (w_valid_i && w_ready_o),
      .w_size_i    (w_size),
      .clear_i     (stats_clear_i),
      .stats_o     (stats_o)
  );

  // READ CROSSINGS
  logic                          ar_fifo_ready;
  logic                          ar_fifo_valid;
  logic                          ar_fifo_pop;
  logic                          ar_back_valid;
  logic                          ar_back_ready;
  port_ar_t                      ar_back;
  logic                          r_back_push;
  logic                          r_fifo_ready;
  port_r_t                       r_back;
  logic     [DataLevelWidth-1:0] r_level;

  fy_async_fifo #(
      .WIDTH($bits(port_ar_t)),
      .DEPTH(CMD_FIFO_DEPTH)
  ) u_ar_fifo (
      .wclk_i   (aclk_i),
      .wrst_ni  (a_rst_n),
      .w_valid_i(ar_push),
      .w_ready_o(ar_fifo_ready),
      .w_data_i (ar_front),
      .w_level_o(ar_level),
      .rclk_i   (cclk_i),
      .rrst_ni  (c_rst_n),
      .r_valid_o(ar_fifo_valid),
      .r_ready_i(ar_fifo_pop),
      .r_data_o (ar_back)
  );

  // The back end reads no crossing while the handshake runs.
  assign ar_back_valid = ar_fifo_valid && c_open;
  assign ar_fifo_pop   = ar_back_ready && c_open;

  fy_async_fifo #(
      .WIDTH           ($bits(port_r_t)),
      .DEPTH           (DATA_FIFO_DEPTH),
      .READ_SYNC_STAGES(RESPONSE_SYNC_STAGES)
  ) u_r_fifo (
      .wclk_i   (cclk_i),
      .wrst_ni  (c_rst_n),
      .w_valid_i(r_back_push),
      .w_ready_o(r_fifo_ready),
      .w_data_i (r_back),
      .w_level_o(r_level),
      .rclk_i   (aclk_i),
      .rrst_ni  (a_rst_n),
      .r_valid_o(r_front_valid),
      .r_ready_i(r_front_pop),
      .r_data_o (r_front)
  );

  // READ SPLIT
  logic                                        alloc_valid;
  logic                                        alloc_bank;
  logic                                        alloc_denied;
  logic                                        alloc_first;
  logic                                        alloc_last;
  logic      [    TagWidth-1:0]                alloc_tag;
  logic      [    AXI_ID_W-1:0]                alloc_id;
  logic      [NUM_CHANNELS-1:0]                alloc_ready;
  logic      [NUM_CHANNELS-1:0][SlotWidth-1:0] alloc_slot;
  logic      [NUM_CHANNELS-1:0]                rq_push;
  read_req_t                                   rq_new;
  logic      [NUM_CHANNELS-1:0]                rq_full;
  logic      [NUM_CHANNELS-1:0]                rq_valid;
  logic      [NUM_CHANNELS-1:0]                rq_pop;
  read_req_t [NUM_CHANNELS-1:0]                rq_head;
  logic                                        rd_busy;

  fy_port_rd_split #(
      .USE_ARUSER    (USE_ARUSER),
      .MAX_READS     (MAX_READS),
      .ROB_BANK_SLOTS(ROB_BANK_SLOTS)
  ) u_rd_split (
      .clk_i         (cclk_i),
      .rst_ni        (b_rst_n),
      .cfg_i         (cfg_i),
      .ar_valid_i    (ar_back_valid),
      .ar_ready_o    (ar_back_ready),
      .ar_tag_i      (ar_back.tag),
      .ar_i          (ar_back.ar),
      .alloc_valid_o (alloc_valid),
      .alloc_bank_o  (alloc_bank),
      .alloc_denied_o(alloc_denied),
      .alloc_first_o (alloc_first),
      .alloc_last_o  (alloc_last),
      .alloc_tag_o   (alloc_tag),
      .alloc_id_o    (alloc_id),
      .alloc_ready_i (alloc_ready),
      .alloc_slot_i  (alloc_slot),
      .rq_push_o     (rq_push),
      .rq_baddr_o    (rq_new.baddr),
      .rq_slot_o     (rq_new.slot),
      .rq_deadline_o (rq_new.deadline),
      .rq_full_i     (rq_full),
      .busy_o        (rd_busy)
  );

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_read_fifo
    fy_port_fifo #(
        .WIDTH($bits(read_req_t)),
        .DEPTH(READ_FIFO_DEPTH)
    ) u_fifo (
        .clk_i  (cclk_i),
        .rst_ni (b_rst_n),
        .push_i (rq_push[c]),
        .data_i (rq_new),
        .full_o (rq_full[c]),
        .pop_i  (rq_pop[c]),
        .valid_o(rq_valid[c]),
        .data_o (rq_head[c]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // ROB
  // Data of reads issued before a port reset still arrives while the port
  // drains, and is not written.
  logic drain_q;
  logic rob_empty;

  fy_port_rob #(
      .MAX_READS      (MAX_READS),
      .ROB_BANK_SLOTS (ROB_BANK_SLOTS),
      .DATA_FIFO_DEPTH(DATA_FIFO_DEPTH)
  ) u_rob (
      .clk_i         (cclk_i),
      .rst_ni        (b_rst_n),
      .alloc_valid_i (alloc_valid),
      .alloc_bank_i  (alloc_bank),
      .alloc_denied_i(alloc_denied),
      .alloc_first_i (alloc_first),
      .alloc_last_i  (alloc_last),
      .alloc_tag_i   (alloc_tag),
      .alloc_id_i    (alloc_id),
      .alloc_ready_o (alloc_ready),
      .alloc_slot_o  (alloc_slot),
      .fill_en_i     (!drain_q),
      .rob_wr_valid_i(rob_wr_valid_i),
      .rob_wr_i      (rob_wr_i),
      .r_level_i     (r_level),
      .r_push_o      (r_back_push),
      .r_tag_o       (r_back.tag),
      .r_o           (r_back.r),
      .empty_o       (rob_empty)
  );

  // WRITE PATH
  logic       wq_valid;
  // ID and burst error feed only the B FIFO, which the read-only variant does not have.
  /* verilator lint_off UNUSEDSIGNAL */
  write_req_t wq_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       wq_pop;
  logic       b_space;
  logic       b_push;
  logic       wr_busy;
  logic       write_backlog;

  if (READ_ONLY) begin : g_read_only
    assign aw_level      = '0;
    assign w_level       = '0;
    assign b_front_valid = 1'b0;
    assign b_front       = '0;
    assign wq_valid      = 1'b0;
    assign wq_head       = '0;
    assign b_space       = 1'b0;
    assign wr_busy       = 1'b0;
    assign write_backlog = 1'b0;
  end else begin : g_write
    logic       aw_fifo_ready;
    logic       aw_fifo_valid;
    logic       aw_fifo_pop;
    logic       aw_back_valid;
    logic       aw_back_ready;
    axi_aw_t    aw_back;
    logic       w_fifo_ready;
    logic       w_fifo_valid;
    logic       w_fifo_pop;
    logic       w_back_valid;
    logic       w_back_ready;
    port_w_t    w_back;
    logic       wq_push;
    logic       wq_full;
    write_req_t wq_new;
    axi_b_t     b_back;

    fy_async_fifo #(
        .WIDTH($bits(axi_aw_t)),
        .DEPTH(CMD_FIFO_DEPTH)
    ) u_aw_fifo (
        .wclk_i   (aclk_i),
        .wrst_ni  (a_rst_n),
        .w_valid_i(aw_push),
        .w_ready_o(aw_fifo_ready),
        .w_data_i (aw_front),
        .w_level_o(aw_level),
        .rclk_i   (cclk_i),
        .rrst_ni  (c_rst_n),
        .r_valid_o(aw_fifo_valid),
        .r_ready_i(aw_fifo_pop),
        .r_data_o (aw_back)
    );

    fy_async_fifo #(
        .WIDTH($bits(port_w_t)),
        .DEPTH(DATA_FIFO_DEPTH)
    ) u_w_fifo (
        .wclk_i   (aclk_i),
        .wrst_ni  (a_rst_n),
        .w_valid_i(w_push),
        .w_ready_o(w_fifo_ready),
        .w_data_i (w_front),
        .w_level_o(w_level),
        .rclk_i   (cclk_i),
        .rrst_ni  (c_rst_n),
        .r_valid_o(w_fifo_valid),
        .r_ready_i(w_fifo_pop),
        .r_data_o (w_back)
    );

    assign aw_back_valid = aw_fifo_valid && c_open;
    assign aw_fifo_pop   = aw_back_ready && c_open;
    assign w_back_valid  = w_fifo_valid && c_open;
    assign w_fifo_pop    = w_back_ready && c_open;

    fy_async_fifo #(
        .WIDTH           ($bits(axi_b_t)),
        .DEPTH           (CMD_FIFO_DEPTH),
        .READ_SYNC_STAGES(RESPONSE_SYNC_STAGES)
    ) u_b_fifo (
        .wclk_i   (cclk_i),
        .wrst_ni  (c_rst_n),
        .w_valid_i(b_push),
        .w_ready_o(b_space),
        .w_data_i (b_back),
        /* verilator lint_off PINCONNECTEMPTY */
        // Room for B is read from w_ready_o, which cannot fall before this side pushes.
        .w_level_o(),
        /* verilator lint_on PINCONNECTEMPTY */
        .rclk_i   (aclk_i),
        .rrst_ni  (a_rst_n),
        .r_valid_o(b_front_valid),
        .r_ready_i(b_front_pop),
        .r_data_o (b_front)
    );

    fy_port_wr_split u_wr_split (
        .clk_i     (cclk_i),
        .rst_ni    (b_rst_n),
        .cfg_i     (cfg_i),
        .aw_valid_i(aw_back_valid),
        .aw_ready_o(aw_back_ready),
        .aw_i      (aw_back),
        .w_valid_i (w_back_valid),
        .w_ready_o (w_back_ready),
        .w_i       (w_back),
        .push_o    (wq_push),
        .req_o     (wq_new),
        .full_i    (wq_full),
        .busy_o    (wr_busy)
    );

    fy_port_fifo #(
        .WIDTH($bits(write_req_t)),
        .DEPTH(WRITE_FIFO_DEPTH)
    ) u_write_fifo (
        .clk_i  (cclk_i),
        .rst_ni (b_rst_n),
        .push_i (wq_push),
        .data_i (wq_new),
        .full_o (wq_full),
        .pop_i  (wq_pop),
        .valid_o(wq_valid),
        .data_o (wq_head),
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign b_back.id = wq_head.id;
    assign b_back.resp = wq_head.err ? RESP_SLVERR : RESP_OKAY;
    assign write_backlog = aw_back_valid || w_back_valid;

    `FY_ASSERT(a_no_write_read_closed, !c_open |-> !aw_fifo_pop && !w_fifo_pop, cclk_i, crst_ni)
    `FY_ASSERT(a_aw_push_room, aw_push |-> aw_fifo_ready, aclk_i, a_rst_n)
    `FY_ASSERT(a_w_push_room, w_push |-> w_fifo_ready, aclk_i, a_rst_n)
  end

  // REQUEST OFFER
  // Each channel offers a read from its own FIFO or the write head when the
  // write is bound there. The choice is kept while the offer waits, so the
  // request stays stable until it is admitted. Once the handshake starts no
  // new offer is made, and one already waiting stays until it is admitted.
  logic     [NUM_CHANNELS-1:0] rd_offer;
  logic     [NUM_CHANNELS-1:0] wr_offer;
  logic     [NUM_CHANNELS-1:0] pick_write;
  logic     [NUM_CHANNELS-1:0] pick_write_q;
  logic     [NUM_CHANNELS-1:0] lock_q;
  logic     [NUM_CHANNELS-1:0] prefer_write_q;
  logic     [NUM_CHANNELS-1:0] admit;
  logic                        wq_ready;
  logic                        wq_drop;
  mem_req_t                    write_req;

  // The last beat of a burst leaves only when its B has room. Room in the B
  // FIFO can only grow until this side pushes, so the offer stays stable.
  assign wq_ready = wq_valid && (!wq_head.last || b_space);
  assign wq_drop  = wq_ready && wq_head.drop;

  always_comb begin
    write_req          = '0;
    write_req.write    = 1'b1;
    write_req.port     = PORT_W'(PORT_ID);
    write_req.baddr    = wq_head.baddr;
    write_req.deadline = wq_head.deadline;
    write_req.strb     = wq_head.strb;
    write_req.data     = wq_head.data;
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_offer
    mem_req_t read_req;

    assign rd_offer[c] = rq_valid[c];
    assign wr_offer[c] = wq_ready && !wq_head.drop && (addr_channel(wq_head.baddr) == 1'(c));

    always_comb begin
      if (lock_q[c]) begin
        pick_write[c] = pick_write_q[c];
      end else if (rd_offer[c] && wr_offer[c]) begin
        pick_write[c] = prefer_write_q[c];
      end else begin
        pick_write[c] = wr_offer[c];
      end
    end

    always_comb begin
      read_req          = '0;
      read_req.port     = PORT_W'(PORT_ID);
      read_req.baddr    = rq_head[c].baddr;
      read_req.slot     = ROB_SLOT_W'(rq_head[c].slot);
      read_req.deadline = rq_head[c].deadline;
    end

    assign req_valid_o[c] = (pick_write[c] ? wr_offer[c] : rd_offer[c]) && (c_open || lock_q[c]);
    assign req_o[c]       = pick_write[c] ? write_req : read_req;
    assign admit[c]       = req_valid_o[c] && req_ready_i[c];
    assign rq_pop[c]      = admit[c] && !pick_write[c];

    always_ff @(posedge cclk_i or negedge b_rst_n) begin
      if (!b_rst_n) begin
        lock_q[c]         <= 1'b0;
        pick_write_q[c]   <= 1'b0;
        prefer_write_q[c] <= 1'b0;
      end else begin
        lock_q[c]       <= req_valid_o[c] && !req_ready_i[c];
        pick_write_q[c] <= pick_write[c];
        if (admit[c]) begin
          prefer_write_q[c] <= !pick_write[c];
        end
      end
    end

    // Checked through the handshake, which must not drop a waiting offer.
    `FY_ASSERT(a_req_stable,
               req_valid_o[c] && !req_ready_i[c] |=> req_valid_o[c] && $stable(req_o[c]), cclk_i,
               crst_ni)
    `FY_ASSERT_KNOWN(a_req_valid_known, req_valid_o[c], cclk_i, b_rst_n)
  end

  assign wq_pop = wq_drop || |(admit & pick_write);
  assign offer_held = |(req_valid_o & ~req_ready_i);
  assign b_push = wq_pop && wq_head.last;

  // DRAIN AND READY
  // After a reset of either domain the back end waits until every read it
  // had issued has returned before the front may accept again.
  logic [NUM_CHANNELS-1:0][InflightW-1:0] inflight_q;
  logic                                   inflight_any;

  assign inflight_any = |inflight_q;

  always_ff @(posedge cclk_i or negedge b_rst_n) begin
    if (!b_rst_n) begin
      drain_q   <= 1'b1;
      back_up_q <= 1'b0;
    end else begin
      if (!inflight_any) begin
        drain_q <= 1'b0;
      end
      back_up_q <= !drain_q && ctrl_ready_i;
    end
  end

  // READS IN FLIGHT
  // Kept through a port reset, because the channels still return the data.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_inflight
    logic issue;

    assign issue = admit[c] && !pick_write[c];

    always_ff @(posedge cclk_i or negedge crst_ni) begin
      if (!crst_ni) begin
        inflight_q[c] <= '0;
      end else begin
        inflight_q[c] <= inflight_q[c] + InflightW'(issue) - InflightW'(rob_wr_valid_i[c]);
      end
    end

    `FY_ASSERT(a_return_owned, rob_wr_valid_i[c] |-> inflight_q[c] != '0 || issue, cclk_i, crst_ni)
    `FY_ASSERT(a_inflight_bound, inflight_q[c] <= InflightW'(ROB_BANK_SLOTS), cclk_i, crst_ni)
  end

  // IDLE
  // Requests that the handshake will drop are not traffic. Reads in flight
  // and an offer that waits for admission still are.
  logic idle_q;

  always_ff @(posedge cclk_i or negedge crst_ni) begin
    if (!crst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !inflight_any && !(|req_valid_o) && (!c_open || (!ar_back_valid && !write_backlog
          && !rd_busy && !wr_busy && !(|rq_valid) && !wq_valid && rob_empty));
    end
  end

  assign idle_o = idle_q;

  // ASSERTIONS
  `FY_ASSERT(a_ar_push_room, ar_push |-> ar_fifo_ready, aclk_i, a_rst_n)
  `FY_ASSERT(a_r_push_room, r_back_push |-> r_fifo_ready, cclk_i, b_rst_n)
  `FY_ASSERT(a_b_push_room, b_push |-> b_space, cclk_i, b_rst_n)
  `FY_ASSERT(a_no_offer_draining, drain_q |-> req_valid_o == '0, cclk_i, b_rst_n)

  // HANDSHAKE CHECKS
  `FY_ASSERT(a_no_offer_in_reset, !c_rst_n |-> req_valid_o == '0, cclk_i, crst_ni)
  `FY_ASSERT(a_no_new_offer_closed, !c_open |-> (req_valid_o & ~lock_q) == '0, cclk_i, crst_ni)
  `FY_ASSERT(a_no_read_closed, !c_open |-> !ar_fifo_pop, cclk_i, crst_ni)
  `FY_ASSERT(a_front_quiet_closed,
             !link |-> !ar_push && !aw_push && !w_push && !r_front_pop && !b_front_pop, aclk_i,
             a_rst_n)
  `FY_ASSERT_KNOWN(a_idle_known, idle_o, cclk_i, crst_ni)

endmodule
