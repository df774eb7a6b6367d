// AXI front of a port in aclk: handshakes, outstanding tables and SLVERR flush.
module fy_port_front
  import fy_pkg::*;
  import fy_port_pkg::*;
#(
    parameter bit READ_ONLY = 1'b0,
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_READS = fy_pkg::MAX_READS,
    parameter int unsigned CMD_FIFO_DEPTH = fy_port_pkg::CMD_FIFO_DEPTH,
    parameter int unsigned DATA_FIFO_DEPTH = fy_port_pkg::DATA_FIFO_DEPTH,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned TagWidth = $clog2(MAX_READS),
    localparam int unsigned CmdLevelWidth = $clog2(CMD_FIFO_DEPTH) + 1,
    localparam int unsigned DataLevelWidth = $clog2(DATA_FIFO_DEPTH) + 1
) (
    input  logic                         aclk_i,
    input  logic                         arst_ni,
    // AXI
    input  logic                         aw_valid_i,
    output logic                         aw_ready_o,
    // The write inputs are left unused in the read-only variant.
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_aw_t                      aw_i,
    input  logic                         w_valid_i,
    output logic                         w_ready_o,
    input  axi_w_t                       w_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         b_valid_o,
    input  logic                         b_ready_i,
    output axi_b_t                       b_o,
    input  logic                         ar_valid_i,
    output logic                         ar_ready_o,
    input  axi_ar_t                      ar_i,
    output logic                         r_valid_o,
    input  logic                         r_ready_i,
    output axi_r_t                       r_o,
    output logic                         active_o,
    // PORT-CLOCK CONFIGURATION AND COUNTER EVENTS
    input  logic    [    RT_LIMIT_W-1:0] rt_limit_i,
    output logic                         r_load_o,
    output logic    [      TagWidth-1:0] r_load_tag_o,
    output logic    [    AXI_SIZE_W-1:0] w_size_o,
    // BACK END STATE
    input  logic                         link_i,        // crossings open to push and pop
    input  logic                         up_i,          // back end ready for new transactions
    // CROSSINGS TO CCLK
    output logic                         ar_push_o,
    output logic    [      TagWidth-1:0] ar_tag_o,
    output axi_ar_t                      ar_o,
    input  logic    [ CmdLevelWidth-1:0] ar_level_i,
    /* verilator lint_off UNUSEDSIGNAL */
    output logic                         aw_push_o,
    output axi_aw_t                      aw_o,
    input  logic    [ CmdLevelWidth-1:0] aw_level_i,
    output logic                         w_push_o,
    output port_w_t                      w_o,
    input  logic    [DataLevelWidth-1:0] w_level_i,
    // CROSSINGS FROM CCLK
    input  logic                         b_valid_i,
    output logic                         b_pop_o,
    input  axi_b_t                       b_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         r_valid_i,
    output logic                         r_pop_o,
    input  logic    [      TagWidth-1:0] r_tag_i,
    input  axi_r_t                       r_i
);

  `include "fy_assert.svh"

  // MODE
  // Flush answers every accepted transaction with SLVERR once the crossings
  // close. It lasts until nothing is outstanding, and new addresses are
  // accepted only once the back end reports itself up again. While the
  // crossings are closed nothing is pushed into them or taken from them.
  logic flush_q;
  logic flush_d;
  logic run_d;
  logic reads_done;
  logic writes_done;

  assign flush_d = !link_i || (flush_q && !(reads_done && writes_done));
  assign run_d   = up_i && link_i && !flush_d;

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_d;
    end
  end

  // READ TABLE
  // Tags are handed out in circular order, so walking from the oldest tag
  // visits the transactions of each ID in AR order.
  logic [MAX_READS-1:0]                   rd_valid_q;
  logic [MAX_READS-1:0][    AXI_ID_W-1:0] rd_id_q;
  logic [MAX_READS-1:0][BEAT_COUNT_W-1:0] rd_left_q;  // beats not yet taken
  logic [   TagWidth:0]                   rd_alloc_q;
  logic [   TagWidth:0]                   rd_oldest_q;
  logic [   TagWidth:0]                   rd_alloc_d;
  logic [   TagWidth:0]                   rd_oldest_d;
  logic [ TagWidth-1:0]                   oldest_tag;
  logic                                   ar_ready_q;
  logic                                   ar_fire;
  logic                                   rt_room;

  assign ar_fire = ar_valid_i && ar_ready_o;
  assign oldest_tag = rd_oldest_q[TagWidth-1:0];
  assign rd_alloc_d = rd_alloc_q + (TagWidth + 1)'(ar_fire);
  assign rd_oldest_d = rd_oldest_q
      + (TagWidth + 1)'((rd_oldest_q != rd_alloc_q) && !rd_valid_q[oldest_tag]);
  assign reads_done = rd_oldest_q == rd_alloc_q;

  assign ar_push_o = ar_fire;
  assign ar_tag_o = rd_alloc_q[TagWidth-1:0];
  assign ar_o = ar_i;
  assign ar_ready_o = ar_ready_q && rt_room && link_i;

  // R OUTPUT REGISTER
  logic                  r_valid_q;
  axi_r_t                r_q;
  logic   [TagWidth-1:0] r_tag_q;
  logic                  r_take;
  logic                  r_from_fifo;
  logic                  r_from_flush;
  logic   [TagWidth-1:0] r_load_tag;

  assign r_take = !r_valid_q || r_ready_i;
  assign r_from_fifo = r_take && r_valid_i && !flush_q && link_i;
  assign r_from_flush = r_take && flush_q && !reads_done && rd_valid_q[oldest_tag]
      && (rd_left_q[oldest_tag] != '0);
  assign r_pop_o = r_from_fifo;
  assign r_load_tag = r_from_fifo ? r_tag_i : oldest_tag;

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      r_valid_q <= 1'b0;
      r_q       <= '0;
      r_tag_q   <= '0;
    end else if (r_take) begin
      r_valid_q <= r_from_fifo || r_from_flush;
      if (r_from_fifo) begin
        r_q     <= r_i;
        r_tag_q <= r_tag_i;
      end else if (r_from_flush) begin
        r_q.id   <= rd_id_q[oldest_tag];
        r_q.data <= '0;
        r_q.resp <= RESP_SLVERR;
        r_q.last <= rd_left_q[oldest_tag] == BEAT_COUNT_W'(1);
        r_tag_q  <= oldest_tag;
      end
    end
  end

  assign r_valid_o    = r_valid_q;
  assign r_o          = r_q;

  assign r_load_o     = r_from_fifo || r_from_flush;
  assign r_load_tag_o = r_load_tag;

  // REAL-TIME BEAT LIMIT
  // The headroom is registered, so ARLEN passes a single compare on its way
  // to ARREADY. Beats returned in the current cycle are credited one cycle
  // later, which only makes the limit stricter. A burst longer than the limit
  // would never fit the headroom, so it is let through once the port has no
  // beat out.
  if (READ_ONLY) begin : g_rt_limit
    localparam int unsigned RtBeatW = RT_LIMIT_W + 1;

    logic [RtBeatW-1:0] rt_beats_q;  // accepted and not yet returned
    logic [RtBeatW-1:0] rt_beats_d;
    logic [RtBeatW-1:0] rt_headroom_q;
    logic               rt_empty_q;  // no beat out
    logic [RtBeatW-1:0] rt_new_beats;
    logic [RtBeatW-1:0] rt_limit;
    logic               r_fire;

    assign r_fire       = r_valid_q && r_ready_i;
    assign rt_limit     = RtBeatW'(rt_limit_i);
    assign rt_new_beats = RtBeatW'(ar_i.len) + RtBeatW'(1);
    assign rt_room      = (rt_new_beats <= rt_headroom_q) || rt_empty_q;
    assign rt_beats_d   = rt_beats_q + (ar_fire ? rt_new_beats : '0) - RtBeatW'(r_fire);

    always_ff @(posedge aclk_i or negedge arst_ni) begin
      if (!arst_ni) begin
        rt_beats_q    <= '0;
        rt_headroom_q <= '0;
        rt_empty_q    <= 1'b1;
      end else begin
        rt_beats_q    <= rt_beats_d;
        rt_headroom_q <= (rt_limit > rt_beats_d) ? rt_limit - rt_beats_d : '0;
        rt_empty_q    <= rt_beats_d == '0;
      end
    end

    `FY_ASSERT(a_rt_return_owned, r_fire |-> rt_beats_q != '0, aclk_i, arst_ni)
    `FY_ASSERT(a_rt_beats_bound, rt_beats_q < RtBeatW'(1 << RT_LIMIT_W), aclk_i, arst_ni)
    `FY_ASSERT(a_rt_empty_matches, rt_empty_q == (rt_beats_q == '0), aclk_i, arst_ni)
    `FY_ASSERT(a_rt_within_limit,
               ar_fire && !rt_empty_q |-> rt_beats_q + rt_new_beats <= $past(rt_limit), aclk_i,
               arst_ni)
  end else begin : g_no_rt_limit
    logic unused_rt_limit;

    assign unused_rt_limit = ^rt_limit_i;
    assign rt_room         = 1'b1;
  end

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      rd_valid_q  <= '0;
      rd_id_q     <= '0;
      rd_left_q   <= '0;
      rd_alloc_q  <= '0;
      rd_oldest_q <= '0;
      ar_ready_q  <= 1'b0;
    end else begin
      if (ar_fire) begin
        rd_valid_q[rd_alloc_q[TagWidth-1:0]] <= 1'b1;
        rd_id_q[rd_alloc_q[TagWidth-1:0]]    <= ar_i.id;
        rd_left_q[rd_alloc_q[TagWidth-1:0]]  <= BEAT_COUNT_W'(ar_i.len) + BEAT_COUNT_W'(1);
      end
      if (r_from_fifo || r_from_flush) begin
        rd_left_q[r_load_tag] <= rd_left_q[r_load_tag] - BEAT_COUNT_W'(1);
      end
      if (r_valid_q && r_ready_i && r_q.last) begin
        rd_valid_q[r_tag_q] <= 1'b0;
      end
      rd_alloc_q <= rd_alloc_d;
      rd_oldest_q <= rd_oldest_d;
      ar_ready_q  <= run_d && ((32'(ar_level_i) + 32'(ar_fire)) < CMD_FIFO_DEPTH)
          && ((rd_alloc_d - rd_oldest_d) < (TagWidth + 1)'(MAX_READS));
    end
  end

  // WRITE PATH
  logic wr_active;

  if (READ_ONLY) begin : g_read_only
    assign aw_ready_o  = 1'b0;
    assign w_ready_o   = 1'b0;
    assign b_valid_o   = 1'b0;
    assign b_o         = '0;
    assign aw_push_o   = 1'b0;
    assign aw_o        = '0;
    assign w_push_o    = 1'b0;
    assign w_o         = '0;
    assign w_size_o    = '0;
    assign b_pop_o     = 1'b0;
    assign writes_done = 1'b1;
    assign wr_active   = 1'b0;
  end else begin : g_write
    // WRITE TABLE
    // Bursts in AW order. wr_w_q is the burst taking W beats, wr_b_q the
    // next to answer, and wr_count_q counts bursts until their B handshake.
    logic [MAX_WRITES-1:0][  AXI_ID_W-1:0] wr_id_q;
    logic [MAX_WRITES-1:0][ AXI_LEN_W-1:0] wr_len_q;
    logic [MAX_WRITES-1:0][AXI_SIZE_W-1:0] wr_size_q;
    logic [ WRITE_PTR_W:0]                 wr_aw_q;
    logic [ WRITE_PTR_W:0]                 wr_w_q;
    logic [ WRITE_PTR_W:0]                 wr_b_q;
    logic [ WRITE_PTR_W:0]                 wr_aw_d;
    logic [ WRITE_PTR_W:0]                 wr_w_d;
    logic [ WRITE_PTR_W:0]                 wr_count_q;
    logic [ WRITE_PTR_W:0]                 wr_count_d;
    logic [ AXI_LEN_W-1:0]                 w_beat_q;
    logic                                  aw_ready_q;
    logic                                  w_ready_q;
    logic                                  aw_fire;
    logic                                  w_fire;
    logic                                  w_burst_end;
    logic                                  b_fire;

    assign aw_fire     = aw_valid_i && aw_ready_o;
    assign w_fire      = w_valid_i && w_ready_q;
    assign w_burst_end = w_fire && (w_beat_q == wr_len_q[wr_w_q[WRITE_PTR_W-1:0]]);
    assign wr_aw_d     = wr_aw_q + (WRITE_PTR_W + 1)'(aw_fire);
    assign wr_w_d      = wr_w_q + (WRITE_PTR_W + 1)'(w_burst_end);
    assign writes_done = wr_count_q == '0;

    assign aw_ready_o  = aw_ready_q && link_i;
    assign w_ready_o   = w_ready_q;
    assign aw_push_o   = aw_fire;
    assign aw_o        = aw_i;
    // Beats taken during a flush are discarded.
    assign w_push_o    = w_fire && !flush_q && link_i;
    assign w_o.data    = w_i.data;
    assign w_o.strb    = w_i.strb;
    assign w_size_o    = wr_size_q[wr_w_q[WRITE_PTR_W-1:0]];

    // B OUTPUT REGISTER
    logic   b_valid_q;
    axi_b_t b_q;
    logic   b_take;
    logic   b_from_fifo;
    logic   b_from_flush;

    assign b_take       = !b_valid_q || b_ready_i;
    assign b_from_fifo  = b_take && b_valid_i && !flush_q && link_i;
    assign b_from_flush = b_take && flush_q && (wr_b_q != wr_w_q);
    assign b_pop_o      = b_from_fifo;
    assign b_fire       = b_valid_q && b_ready_i;
    assign b_valid_o    = b_valid_q;
    assign b_o          = b_q;
    assign wr_count_d   = wr_count_q + (WRITE_PTR_W + 1)'(aw_fire) - (WRITE_PTR_W + 1)'(b_fire);

    always_ff @(posedge aclk_i or negedge arst_ni) begin
      if (!arst_ni) begin
        b_valid_q <= 1'b0;
        b_q       <= '0;
      end else if (b_take) begin
        b_valid_q <= b_from_fifo || b_from_flush;
        if (b_from_fifo) begin
          b_q <= b_i;
        end else if (b_from_flush) begin
          b_q.id   <= wr_id_q[wr_b_q[WRITE_PTR_W-1:0]];
          b_q.resp <= RESP_SLVERR;
        end
      end
    end

    always_ff @(posedge aclk_i or negedge arst_ni) begin
      if (!arst_ni) begin
        wr_id_q    <= '0;
        wr_len_q   <= '0;
        wr_size_q  <= '0;
        wr_aw_q    <= '0;
        wr_w_q     <= '0;
        wr_b_q     <= '0;
        wr_count_q <= '0;
        w_beat_q   <= '0;
        aw_ready_q <= 1'b0;
        w_ready_q  <= 1'b0;
      end else begin
        if (aw_fire) begin
          wr_id_q[wr_aw_q[WRITE_PTR_W-1:0]]   <= aw_i.id;
          wr_len_q[wr_aw_q[WRITE_PTR_W-1:0]]  <= aw_i.len;
          wr_size_q[wr_aw_q[WRITE_PTR_W-1:0]] <= aw_i.size;
        end
        if (w_fire) begin
          w_beat_q <= w_burst_end ? '0 : w_beat_q + AXI_LEN_W'(1);
        end
        if (b_from_fifo || b_from_flush) begin
          wr_b_q <= wr_b_q + (WRITE_PTR_W + 1)'(1);
        end
        wr_aw_q <= wr_aw_d;
        wr_w_q <= wr_w_d;
        wr_count_q <= wr_count_d;
        aw_ready_q <= run_d && ((32'(aw_level_i) + 32'(aw_fire)) < CMD_FIFO_DEPTH)
            && (wr_count_d < (WRITE_PTR_W + 1)'(MAX_WRITES));
        // W is taken only for bursts whose AW is in, and is discarded during
        // a flush so that the burst can be answered.
        w_ready_q <= (wr_w_d != wr_aw_d)
            && (flush_d || (link_i && ((32'(w_level_i) + 32'(w_push_o)) < DATA_FIFO_DEPTH)));
      end
    end

    assign wr_active = !writes_done;

    // ASSERTIONS
    `FY_ASSERT(a_wlast_matches, w_fire |-> w_i.last == w_burst_end, aclk_i, arst_ni)
    `FY_ASSERT(a_b_in_aw_order, b_from_fifo |-> b_i.id == wr_id_q[wr_b_q[WRITE_PTR_W-1:0]], aclk_i,
               arst_ni)
    `FY_ASSERT(a_b_after_w, b_from_fifo |-> wr_b_q != wr_w_q, aclk_i, arst_ni)
    `FY_ASSERT(a_aw_in_hold, aw_valid_i && !aw_ready_o |=> aw_valid_i && $stable(aw_i), aclk_i,
               arst_ni)
    `FY_ASSERT(a_w_in_hold, w_valid_i && !w_ready_o |=> w_valid_i && $stable(w_i), aclk_i, arst_ni)
    `FY_ASSERT_KNOWN(a_aw_ready_known, aw_ready_o, aclk_i, arst_ni)
    `FY_ASSERT_KNOWN(a_w_ready_known, w_ready_o, aclk_i, arst_ni)
    `FY_ASSERT_KNOWN(a_b_valid_known, b_valid_o, aclk_i, arst_ni)
    `FY_ASSERT(a_write_limit, wr_count_q <= (WRITE_PTR_W + 1)'(MAX_WRITES), aclk_i, arst_ni)
  end

  // ACTIVITY
  logic active_q;

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= ar_valid_i || aw_valid_i || w_valid_i || !reads_done || wr_active || r_valid_q;
    end
  end

  assign active_o = active_q;

  // ASSERTIONS
  `FY_ASSERT(a_r_from_fifo_owned, r_from_fifo |-> rd_valid_q[r_tag_i] && rd_left_q[r_tag_i] != '0,
             aclk_i, arst_ni)
  `FY_ASSERT(a_r_id_matches, r_from_fifo |-> r_i.id == rd_id_q[r_tag_i], aclk_i, arst_ni)
  `FY_ASSERT(a_rlast_matches, r_from_fifo |-> r_i.last == (rd_left_q[r_tag_i] == BEAT_COUNT_W'(1)),
             aclk_i, arst_ni)
  `FY_ASSERT(a_read_limit, (rd_alloc_q - rd_oldest_q) <= (TagWidth + 1)'(MAX_READS), aclk_i,
             arst_ni)
  `FY_ASSERT(a_alloc_free, ar_fire |-> !rd_valid_q[rd_alloc_q[TagWidth-1:0]], aclk_i, arst_ni)
  `FY_ASSERT(a_ar_in_hold, ar_valid_i && !ar_ready_o |=> ar_valid_i && $stable(ar_i), aclk_i,
             arst_ni)
  `FY_ASSERT_KNOWN(a_ar_ready_known, ar_ready_o, aclk_i, arst_ni)
  `FY_ASSERT_KNOWN(a_r_valid_known, r_valid_o, aclk_i, arst_ni)
  `FY_ASSERT_KNOWN(a_active_known, active_o, aclk_i, arst_ni)
  `FY_ASSERT(a_r_hold, r_valid_o && !r_ready_i |=> r_valid_o && $stable(r_o), aclk_i, arst_ni)
  `FY_ASSERT(a_b_hold, b_valid_o && !b_ready_i |=> b_valid_o && $stable(b_o), aclk_i, arst_ni)

endmodule
