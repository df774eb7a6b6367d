// Byte and read latency counters of one port, in aclk and reset only by the port's own reset.
module fy_port_stats
  import fy_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned MAX_READS = fy_pkg::MAX_READS,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned TagWidth  = $clog2(MAX_READS)
) (
    input  logic                         aclk_i,
    input  logic                         arst_ni,
    // AR HANDSHAKE
    input  logic                         ar_fire_i,
    input  logic        [  TagWidth-1:0] ar_tag_i,
    input  logic        [AXI_SIZE_W-1:0] ar_size_i,
    // R OUTPUT REGISTER LOAD
    input  logic                         r_load_i,
    input  logic        [  TagWidth-1:0] r_load_tag_i,
    // BEAT HANDSHAKES
    input  logic                         r_fire_i,
    input  logic                         r_last_i,
    input  logic                         w_fire_i,
    input  logic        [AXI_SIZE_W-1:0] w_size_i,
    // COUNTERS
    input  logic                         clear_i,
    output port_stats_t                  stats_o
);

  `include "fy_assert.svh"

  localparam int unsigned TimeW = 32;
  localparam int unsigned BeatBytesW = (1 << AXI_SIZE_W) + 1;
  localparam int unsigned MaxW = 16;

  typedef struct packed {
    logic [AXI_SIZE_W-1:0] size;
    logic [TimeW-1:0]      start;  // aclk time of the AR handshake
  } read_start_t;

  // TIME
  logic [TimeW-1:0] time_q;

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + TimeW'(1);
    end
  end

  // START TIMES BY READ TAG
  // The entry of a tag is read when a beat of that read enters the R output
  // register, so the word is ready while the beat waits for its handshake.
  read_start_t ar_entry;
  read_start_t r_entry;

  assign ar_entry.size  = ar_size_i;
  assign ar_entry.start = time_q;

  fy_ram_1r1w #(
      .DEPTH(MAX_READS),
      .WIDTH($bits(read_start_t))
  ) u_start_ram (
      .clk_i  (aclk_i),
      .we_i   (ar_fire_i),
      .waddr_i(ar_tag_i),
      .wdata_i(ar_entry),
      .re_i   (r_load_i),
      .raddr_i(r_load_tag_i),
      .rdata_o(r_entry)
  );

  // BEAT STAGE
  logic [BeatBytesW-1:0] rd_add_q;
  logic [BeatBytesW-1:0] wr_add_q;
  logic                  done_q;
  logic [     TimeW-1:0] latency_q;

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      rd_add_q  <= '0;
      wr_add_q  <= '0;
      done_q    <= 1'b0;
      latency_q <= '0;
    end else begin
      rd_add_q  <= r_fire_i ? BeatBytesW'(1) << r_entry.size : '0;
      wr_add_q  <= w_fire_i ? BeatBytesW'(1) << w_size_i : '0;
      done_q    <= r_fire_i && r_last_i;
      latency_q <= time_q - r_entry.start;
    end
  end

  // ACCUMULATORS
  // A clear restarts from the beats of the clearing cycle, so the value read
  // out at the clear and the value after it add up to every beat.
  port_stats_t            stats_q;
  port_stats_t            base;
  logic        [ TimeW:0] sum_wide;
  logic        [MaxW-1:0] latency_short;

  assign base = clear_i ? '0 : stats_q;
  assign sum_wide = {1'b0, base.lat_sum} + {1'b0, latency_q};
  assign latency_short = (|latency_q[TimeW-1:MaxW]) ? '1 : latency_q[MaxW-1:0];

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      stats_q <= '0;
    end else begin
      stats_q.rd_bytes <= base.rd_bytes + 64'(rd_add_q);
      stats_q.wr_bytes <= base.wr_bytes + 64'(wr_add_q);
      if (done_q) begin
        stats_q.lat_sum   <= sum_wide[TimeW] ? '1 : sum_wide[TimeW-1:0];
        stats_q.lat_max   <= (latency_short > base.lat_max) ? latency_short : base.lat_max;
        stats_q.lat_count <= base.lat_count + 32'd1;
      end else begin
        stats_q.lat_sum   <= base.lat_sum;
        stats_q.lat_max   <= base.lat_max;
        stats_q.lat_count <= base.lat_count;
      end
    end
  end

  assign stats_o = stats_q;

  // ASSERTIONS
  `FY_ASSERT(a_no_load_and_write_same_tag, !(ar_fire_i && r_load_i && ar_tag_i == r_load_tag_i),
             aclk_i, arst_ni)
  `FY_ASSERT(a_sum_grows, !clear_i |=> stats_q.lat_sum >= $past(stats_q.lat_sum), aclk_i, arst_ni)
  `FY_ASSERT(a_max_grows, !clear_i |=> stats_q.lat_max >= $past(stats_q.lat_max), aclk_i, arst_ni)
  `FY_ASSERT_KNOWN(a_stats_known, stats_o, aclk_i, arst_ni)
  `FY_ASSERT_KNOWN(a_done_known, done_q, aclk_i, arst_ni)

endmodule
