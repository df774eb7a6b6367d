// Read or write phase of the channel, with the write-drain watermarks.
module fy_sched_dir
  import fy_pkg::*;
  import fy_sched_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic           [QUEUE_IDX_W-1:0] wr_high_i,
    input  logic           [QUEUE_IDX_W-1:0] wr_low_i,
    input  logic           [           15:0] wait_bound_i,
    input  logic           [  QUEUE_IDX_W:0] write_count_i,
    input  sched_dir_sum_t                   sum_i,
    input  logic                             wr_issued_i,
    output logic                             write_o
);

  `include "fy_assert.svh"

  logic        write_q;
  logic        forced_q;
  logic [15:0] wait_q;
  logic        overdue;
  logic        above_high;
  logic        at_low;
  logic        to_write;
  logic        to_read;
  logic        owner_waits;

  assign above_high = (write_count_i >= {1'b0, wr_high_i});
  assign at_low     = (write_count_i <= {1'b0, wr_low_i});

  // WRITE AGE
  // Writes never become urgent by waiting, so a long read phase is ended here
  // once a write has been eligible for the queue wait bound. The phase entered
  // this way lasts at least until one WR has gone.
  assign overdue    = (wait_bound_i != '0) && (wait_q >= wait_bound_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q   <= '0;
      forced_q <= 1'b0;
    end else begin
      if (write_q || !sum_i.write_eligible) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end

      if (!write_q && !owner_waits && to_write && overdue) begin
        forced_q <= 1'b1;
      end else if (wr_issued_i || !write_q) begin
        forced_q <= 1'b0;
      end
    end
  end

  // PHASE CHANGES
  // Write phase is entered only with a write that can go, and is left at once
  // when none can, so neither phase waits on the other forever. An urgent read
  // outranks the watermarks in both phases, and the low watermark counts only
  // below the high one, or the phases would alternate every cycle.
  assign to_write = sum_i.write_eligible &&
      ((sum_i.urgent_write && !sum_i.urgent_read) ||
       (!sum_i.urgent_read && (above_high || overdue || !sum_i.read_eligible ||
                               sum_i.oldest_read_blocked)));

  assign to_read = !sum_i.write_eligible ||
      (sum_i.read_eligible && !sum_i.urgent_write && !forced_q &&
       (sum_i.urgent_read || (at_low && !above_high && !sum_i.read_blocked)));

  // OWNED ROWS
  // A row opened for an urgent entry stays open until that entry's column
  // command goes, so the phase follows the oldest such entry ahead of every
  // rule above, the forced write phase included. Each owner is served in its
  // own phase, and an owner that takes over is older, so the turns end.
  assign owner_waits = sum_i.owner_read || sum_i.owner_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else if (owner_waits) begin
      write_q <= sum_i.owner_write;
    end else if (write_q) begin
      write_q <= !to_read;
    end else begin
      write_q <= to_write;
    end
  end

  assign write_o = write_q;

  // ASSERTIONS
  `FY_ASSERT(a_enter_write_with_write, !write_q && !sum_i.write_eligible |=> !write_q, clk_i,
             rst_ni)
  `FY_ASSERT(a_leave_write_without_write, write_q && !sum_i.write_eligible |=> !write_q, clk_i,
             rst_ni)
  `FY_ASSERT(a_one_owner_direction, !(sum_i.owner_read && sum_i.owner_write), clk_i, rst_ni)
  `FY_ASSERT(a_owner_write_eligible, sum_i.owner_write |-> sum_i.write_eligible, clk_i, rst_ni)
  `FY_COVER(c_owner_turn, (write_q != sum_i.owner_write) && owner_waits, clk_i, rst_ni)
  `FY_COVER(c_write_phase, !write_q ##1 write_q, clk_i, rst_ni)
  `FY_COVER(c_read_phase, write_q ##1 !write_q, clk_i, rst_ni)

  // COVER POINTS
  `FY_COVER(c_write_end_no_eligible, write_q && !sum_i.write_eligible && !owner_waits, clk_i,
            rst_ni)

endmodule
