// Read reorder buffer: two slot banks, one per channel, released in order per ID.
module fy_port_rob
  import fy_pkg::*;
  import fy_port_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_READS = fy_pkg::MAX_READS,
    parameter int unsigned ROB_BANK_SLOTS = fy_pkg::ROB_BANK_SLOTS,
    parameter int unsigned DATA_FIFO_DEPTH = fy_port_pkg::DATA_FIFO_DEPTH,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned TagWidth = $clog2(MAX_READS),
    localparam int unsigned SlotWidth = $clog2(ROB_BANK_SLOTS),
    localparam int unsigned DataLevelWidth = $clog2(DATA_FIFO_DEPTH) + 1
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // SLOT ALLOCATION
    input  logic                                        alloc_valid_i,
    input  logic                                        alloc_bank_i,
    input  logic                                        alloc_denied_i,
    input  logic                                        alloc_first_i,
    input  logic                                        alloc_last_i,
    input  logic    [      TagWidth-1:0]                alloc_tag_i,
    input  logic    [      AXI_ID_W-1:0]                alloc_id_i,
    output logic    [  NUM_CHANNELS-1:0]                alloc_ready_o,
    output logic    [  NUM_CHANNELS-1:0][SlotWidth-1:0] alloc_slot_o,
    // READ DATA FROM THE CHANNELS
    input  logic                                        fill_en_i,
    input  logic    [  NUM_CHANNELS-1:0]                rob_wr_valid_i,
    input  rob_wr_t [  NUM_CHANNELS-1:0]                rob_wr_i,
    // R TOWARD THE FRONT
    input  logic    [DataLevelWidth-1:0]                r_level_i,
    output logic                                        r_push_o,
    output logic    [      TagWidth-1:0]                r_tag_o,
    output axi_r_t                                      r_o,
    output logic                                        empty_o
);

  `include "fy_assert.svh"

  localparam int unsigned WindowCountW = $clog2(ROB_WINDOW + 1);

  typedef struct packed {
    logic [TagWidth-1:0]                    tag;
    logic [AXI_ID_W-1:0]                    id;
    logic                                   bank;       // bank of the next beat
    logic [NUM_CHANNELS-1:0][SlotWidth-1:0] next_slot;  // next beat slot in each bank
  } rob_txn_t;

  // SLOT STATE
  logic     [NUM_CHANNELS-1:0][ROB_BANK_SLOTS-1:0] busy_q;
  logic     [NUM_CHANNELS-1:0][ROB_BANK_SLOTS-1:0] filled_q;
  logic     [NUM_CHANNELS-1:0][ROB_BANK_SLOTS-1:0] err_q;
  logic     [NUM_CHANNELS-1:0][ROB_BANK_SLOTS-1:0] linked_q;  // next beat has its slot
  logic     [NUM_CHANNELS-1:0][ROB_BANK_SLOTS-1:0] last_q;
  logic     [NUM_CHANNELS-1:0][ROB_BANK_SLOTS-1:0] next_bank_q;
  logic     [NUM_CHANNELS-1:0][     SlotWidth-1:0] alloc_ptr_q;
  logic                                            prev_bank_q;
  logic     [   SlotWidth-1:0]                     prev_slot_q;

  // TRANSACTION QUEUE
  // Holds every transaction that has not reached the window. The front
  // allows at most MAX_READS, so the queue never fills.
  logic                                            txn_push;
  logic                                            txn_pop;
  logic                                            txn_full;
  logic                                            txn_valid;
  rob_txn_t                                        txn_new;
  rob_txn_t                                        txn_head;

  assign txn_push = alloc_valid_i && alloc_first_i;

  always_comb begin
    txn_new           = '0;
    txn_new.tag       = alloc_tag_i;
    txn_new.id        = alloc_id_i;
    txn_new.bank      = alloc_bank_i;
    txn_new.next_slot = alloc_ptr_q;
  end

  fy_port_fifo #(
      .WIDTH($bits(rob_txn_t)),
      .DEPTH(MAX_READS)
  ) u_txn_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (txn_push),
      .data_i (txn_new),
      .full_o (txn_full),
      .pop_i  (txn_pop),
      .valid_o(txn_valid),
      .data_o (txn_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ALLOCATION
  // Slots of a bank are handed out in circular order. The splitter works on
  // one transaction at a time, so each transaction holds a contiguous run of
  // slots in each bank and the window only needs a pointer per bank.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_alloc
    assign alloc_ready_o[c] = !busy_q[c][alloc_ptr_q[c]] && !txn_full;
    assign alloc_slot_o[c]  = alloc_ptr_q[c];
  end

  // RELEASE WINDOW
  // The oldest transactions in AR order. An entry may release when no older
  // entry has its ID, so R beats of one ID leave in AR order.
  rob_txn_t [ROB_WINDOW-1:0] win_q;
  rob_txn_t [ROB_WINDOW-1:0] win_d;
  logic [WindowCountW-1:0] win_count_q;
  logic [WindowCountW-1:0] win_count_d;
  logic [ROB_WINDOW-1:0] blocked;
  logic [ROB_WINDOW-1:0] candidate;

  for (genvar k = 0; k < ROB_WINDOW; k++) begin : g_candidate
    logic                 bank;
    logic [SlotWidth-1:0] slot;
    logic [          k:0] older_same_id;

    assign bank = win_q[k].bank;
    assign slot = win_q[k].next_slot[bank];

    for (genvar j = 0; j <= k; j++) begin : g_older
      if (j < k) begin : g_compare
        assign older_same_id[j] = (win_q[j].id == win_q[k].id);
      end else begin : g_self
        assign older_same_id[j] = 1'b0;
      end
    end

    assign blocked[k] = |older_same_id;
    assign candidate[k] = (WindowCountW'(k) < win_count_q) && !blocked[k] && filled_q[bank][slot]
        && (linked_q[bank][slot] || last_q[bank][slot]);
  end

  // RELEASE PICK
  // A beat is read only when the R FIFO has room for it and for the beat
  // already read last cycle, because the FIFO level is a cycle behind.
  logic                          space;
  logic                          release_valid;
  logic [$clog2(ROB_WINDOW)-1:0] pick;
  logic                          release_bank;
  logic [         SlotWidth-1:0] release_slot;
  logic                          release_last;
  logic                          stage_valid_q;

  assign space = (32'(r_level_i) + 32'(stage_valid_q)) < DATA_FIFO_DEPTH;

  always_comb begin
    pick = '0;
    for (int k = ROB_WINDOW - 1; k >= 0; k--) begin
      if (candidate[k]) begin
        pick = k[$clog2(ROB_WINDOW)-1:0];
      end
    end
  end

  assign release_valid = space && |candidate;
  assign release_bank  = win_q[pick].bank;
  assign release_slot  = win_q[pick].next_slot[release_bank];
  assign release_last  = last_q[release_bank][release_slot];

  // WINDOW UPDATE
  always_comb begin
    win_d = win_q;
    win_count_d = win_count_q;
    if (release_valid) begin
      win_d[pick].next_slot[release_bank] = release_slot + SlotWidth'(1);
      win_d[pick].bank = next_bank_q[release_bank][release_slot];
      if (release_last) begin
        for (int k = 0; k < ROB_WINDOW - 1; k++) begin
          if (k >= 32'(pick)) begin
            win_d[k] = win_d[k+1];
          end
        end
        win_count_d = win_count_q - WindowCountW'(1);
      end
    end
    txn_pop = txn_valid && (win_count_d < WindowCountW'(ROB_WINDOW));
    if (txn_pop) begin
      win_d[win_count_d[$clog2(ROB_WINDOW)-1:0]] = txn_head;
      win_count_d = win_count_d + WindowCountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q       <= '0;
      win_count_q <= '0;
    end else begin
      win_q       <= win_d;
      win_count_q <= win_count_d;
    end
  end

  // SLOT UPDATE
  // The controller carries slots at its own width, of which this bank size
  // uses the low bits.
  logic [NUM_CHANNELS-1:0]                fill;
  logic [NUM_CHANNELS-1:0][SlotWidth-1:0] fill_slot;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_fill
    assign fill[c]      = fill_en_i && rob_wr_valid_i[c];
    assign fill_slot[c] = rob_wr_i[c].slot[SlotWidth-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      filled_q    <= '0;
      err_q       <= '0;
      linked_q    <= '0;
      last_q      <= '0;
      next_bank_q <= '0;
      alloc_ptr_q <= '0;
      prev_bank_q <= 1'b0;
      prev_slot_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        busy_q[alloc_bank_i][alloc_ptr_q[alloc_bank_i]] <= 1'b1;
        filled_q[alloc_bank_i][alloc_ptr_q[alloc_bank_i]] <= alloc_denied_i;
        err_q[alloc_bank_i][alloc_ptr_q[alloc_bank_i]] <= alloc_denied_i;
        linked_q[alloc_bank_i][alloc_ptr_q[alloc_bank_i]] <= 1'b0;
        last_q[alloc_bank_i][alloc_ptr_q[alloc_bank_i]] <= alloc_last_i;
        alloc_ptr_q[alloc_bank_i] <= alloc_ptr_q[alloc_bank_i] + SlotWidth'(1);
        prev_bank_q <= alloc_bank_i;
        prev_slot_q <= alloc_ptr_q[alloc_bank_i];
        if (!alloc_first_i) begin
          linked_q[prev_bank_q][prev_slot_q]    <= 1'b1;
          next_bank_q[prev_bank_q][prev_slot_q] <= alloc_bank_i;
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (fill[c]) begin
          filled_q[c][fill_slot[c]] <= 1'b1;
          err_q[c][fill_slot[c]]    <= rob_wr_i[c].err;
        end
      end
      if (release_valid) begin
        busy_q[release_bank][release_slot]   <= 1'b0;
        filled_q[release_bank][release_slot] <= 1'b0;
      end
    end
  end

  // DATA STORAGE
  logic [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] read_data;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_bank
    fy_ram_1r1w #(
        .DEPTH(ROB_BANK_SLOTS),
        .WIDTH(AXI_DATA_W)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (fill[c]),
        .waddr_i(fill_slot[c]),
        .wdata_i(rob_wr_i[c].data),
        .re_i   (release_valid && (release_bank == 1'(c))),
        .raddr_i(release_slot),
        .rdata_o(read_data[c])
    );
  end

  // OUTPUT STAGE
  logic                stage_bank_q;
  logic                stage_err_q;
  logic                stage_last_q;
  logic [TagWidth-1:0] stage_tag_q;
  logic [AXI_ID_W-1:0] stage_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_bank_q  <= 1'b0;
      stage_err_q   <= 1'b0;
      stage_last_q  <= 1'b0;
      stage_tag_q   <= '0;
      stage_id_q    <= '0;
    end else begin
      stage_valid_q <= release_valid;
      if (release_valid) begin
        stage_bank_q <= release_bank;
        stage_err_q  <= err_q[release_bank][release_slot];
        stage_last_q <= release_last;
        stage_tag_q  <= win_q[pick].tag;
        stage_id_q   <= win_q[pick].id;
      end
    end
  end

  assign r_push_o = stage_valid_q;
  assign r_tag_o  = stage_tag_q;
  assign r_o.id   = stage_id_q;
  assign r_o.data = stage_err_q ? '0 : read_data[stage_bank_q];
  assign r_o.resp = stage_err_q ? RESP_SLVERR : RESP_OKAY;
  assign r_o.last = stage_last_q;

  assign empty_o  = !(|busy_q) && (win_count_q == '0) && !txn_valid && !stage_valid_q;

  // ASSERTIONS
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_assert
    `FY_ASSERT(a_fill_busy, fill[c] |-> busy_q[c][fill_slot[c]], clk_i, rst_ni)
    `FY_ASSERT(a_fill_once, fill[c] |-> !filled_q[c][fill_slot[c]], clk_i, rst_ni)
    `FY_ASSERT(a_fill_in_bank, fill[c] |-> 32'(rob_wr_i[c].slot) < ROB_BANK_SLOTS, clk_i, rst_ni)
  end
  `FY_ASSERT(a_txn_no_overflow, !(txn_push && txn_full), clk_i, rst_ni)
  `FY_ASSERT(a_alloc_free, alloc_valid_i |-> alloc_ready_o[alloc_bank_i], clk_i, rst_ni)
  `FY_ASSERT(a_release_busy, release_valid |-> busy_q[release_bank][release_slot], clk_i, rst_ni)
  `FY_ASSERT(a_window_packed, win_count_q <= WindowCountW'(ROB_WINDOW), clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_push_known, r_push_o, clk_i, rst_ni)
  `FY_COVER(c_release_not_oldest, release_valid && pick != '0, clk_i, rst_ni)

endmodule
