// Read or write phase of the channel, with the write-drain watermarks.
module fy_sched_dir
  import fy_pkg::*;
  import fy_sched_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic           [QUEUE_IDX_W-1:0] wr_high_i,
    input  logic           [QUEUE_IDX_W-1:0] wr_low_i,
    input  logic           [QUEUE_IDX_W-1:0] drain_min_i,
    input  logic           [            7:0] drain_cycles_i,
    input  logic           [           15:0] wait_bound_i,
    input  logic           [  QUEUE_IDX_W:0] write_count_i,
    input  sched_dir_sum_t                   sum_i,
    input  logic                             wr_issued_i,
    input  logic                             rt_wait_i,       // real-time port within budget asks
    output logic                             write_o,
    output logic                             drain_o,
    output logic                             turn_o,
    output logic                             join_o           // urgent reads join the turn reads
);

  `include "fy_assert.svh"

  logic        write_q;
  logic        write_d;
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

  // DRAIN
  // A drain starts at the high watermark whatever the reads need, and urgent
  // reads can end it only once it has issued the minimum of writes or run
  // the cycle limit. The low watermark ends it only below the high one, or a
  // drain would restart every other cycle and never reach its limits. The
  // reads that were urgent at such a turn are then served before the next
  // drain, or a queue held at the high watermark would drain forever.
  logic                   drain_q;
  logic [QUEUE_IDX_W-1:0] drain_writes_q;
  logic [            7:0] drain_age_q;
  logic                   window_q;
  logic                   window_new_q;
  logic                   window;
  logic                   held;
  logic                   drain_start;
  logic                   drain_done;
  logic                   drain_turn;
  logic                   drain_stop;

  // REAL-TIME REQUESTS AT THE TURN
  // Requests that the real-time port still offers at the turn wait for an
  // entry or for their admission, so they are not among the turn reads. A
  // note taken at the turn holds the next drain while the port keeps
  // offering requests within budget, and the reads that become urgent
  // meanwhile join the turn reads. The drain age restarts at the turn and
  // ends the note at the cycle limit, so a port at a high rate cannot hold
  // the writes back. The offer counts one cycle longer because an admission
  // reaches the queue two cycles after its grant.
  logic                   note_q;
  logic                   note_last_q;
  logic                   rt_wait_q;
  logic                   note_end;

  assign note_end    = !(rt_wait_i || rt_wait_q) || (drain_age_q >= drain_cycles_i);

  // The turn reads reach the summary two cycles after the turn, and reads
  // joined in the last cycle of the note one cycle after it.
  assign window      = window_q && (window_new_q || sum_i.turn_reads_left);
  assign held        = window || note_q || note_last_q;
  assign drain_start = !drain_q && !held && above_high && sum_i.write_eligible;
  assign drain_done  = (drain_writes_q >= drain_min_i) || (drain_age_q >= drain_cycles_i);
  assign drain_turn  = drain_q && sum_i.write_eligible && sum_i.urgent_read && drain_done;
  assign drain_stop  = drain_q && (!sum_i.write_eligible || drain_turn || (at_low && !above_high));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q        <= 1'b0;
      drain_writes_q <= '0;
      drain_age_q    <= '0;
      window_q       <= 1'b0;
      window_new_q   <= 1'b0;
      note_q         <= 1'b0;
      note_last_q    <= 1'b0;
      rt_wait_q      <= 1'b0;
    end else begin
      if (drain_start) begin
        drain_q        <= 1'b1;
        drain_writes_q <= '0;
        drain_age_q    <= 8'd1;
      end else if (drain_turn) begin
        drain_q     <= 1'b0;
        drain_age_q <= 8'd1;
      end else if (drain_stop) begin
        drain_q <= 1'b0;
      end else if (drain_q) begin
        if (wr_issued_i && (drain_writes_q != '1)) begin
          drain_writes_q <= drain_writes_q + 1'b1;
        end
        if (drain_age_q != '1) begin
          drain_age_q <= drain_age_q + 1'b1;
        end
      end else if (note_q && (drain_age_q != '1)) begin
        drain_age_q <= drain_age_q + 1'b1;
      end

      window_new_q <= drain_turn;
      if (drain_turn) begin
        window_q <= 1'b1;
      end else if (!held) begin
        window_q <= 1'b0;
      end

      rt_wait_q   <= rt_wait_i;
      note_last_q <= note_q;
      if (drain_turn) begin
        note_q <= rt_wait_i || rt_wait_q;
      end else if (note_end) begin
        note_q <= 1'b0;
      end
    end
  end

  // PHASE CHANGES
  // Write phase is entered only with a write that can go, and is left at once
  // when none can, so neither phase waits on the other forever. Outside a
  // drain an urgent read outranks the watermarks, and the low watermark counts
  // only below the high one, or the phases would alternate every cycle.
  assign to_write = sum_i.write_eligible && !window &&
      ((sum_i.urgent_write && !sum_i.urgent_read) ||
       (!sum_i.urgent_read && (overdue || !sum_i.read_eligible || sum_i.oldest_read_blocked)));

  assign to_read = !sum_i.write_eligible ||
      (sum_i.read_eligible && !sum_i.urgent_write && !forced_q &&
       (sum_i.urgent_read || (at_low && !above_high && !sum_i.read_blocked)));

  // OWNED ROWS
  // A row opened for a forcing entry stays open until that entry's column
  // command goes, so outside a drain the phase follows the oldest such entry
  // ahead of every rule above, the forced write phase included. Each owner is
  // served in its own phase, and an owner that takes over is older, so the
  // turns end.
  assign owner_waits = sum_i.owner_read || sum_i.owner_write;

  always_comb begin
    if (drain_start) begin
      write_d = 1'b1;
    end else if (drain_q && !drain_stop) begin
      write_d = 1'b1;
    end else if (drain_q && (drain_turn || !sum_i.write_eligible)) begin
      write_d = 1'b0;
    end else if (owner_waits) begin
      write_d = sum_i.owner_write;
    end else if (write_q) begin
      write_d = !to_read;
    end else begin
      write_d = to_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_d;
    end
  end

  assign write_o = write_q;
  assign drain_o = drain_q;
  assign turn_o  = drain_turn;
  assign join_o  = note_q;

  // ASSERTIONS
  `FY_ASSERT(a_enter_write_with_write, !write_q && !sum_i.write_eligible |=> !write_q, clk_i,
             rst_ni)
  `FY_ASSERT(a_leave_write_without_write, write_q && !sum_i.write_eligible |=> !write_q, clk_i,
             rst_ni)
  `FY_ASSERT(a_one_owner_direction, !(sum_i.owner_read && sum_i.owner_write), clk_i, rst_ni)
  `FY_ASSERT(a_owner_write_eligible, sum_i.owner_write |-> sum_i.write_eligible, clk_i, rst_ni)
  `FY_ASSERT(a_drain_writes, drain_q |-> write_q, clk_i, rst_ni)
  `FY_ASSERT(a_drain_bounded,
             drain_q && sum_i.urgent_read && (drain_age_q >= drain_cycles_i) |=> !drain_q, clk_i,
             rst_ni)
  `FY_ASSERT(a_turn_reads, drain_turn |=> !write_q, clk_i, rst_ni)
  `FY_ASSERT(a_note_from_turn, !note_q ##1 note_q |-> $past(drain_turn), clk_i, rst_ni)
  `FY_ASSERT(a_note_bounded, note_q && (drain_age_q >= drain_cycles_i) |=> !note_q, clk_i, rst_ni)
  `FY_ASSERT(a_no_drain_in_note, note_q |-> !drain_q, clk_i, rst_ni)
  `FY_COVER(c_owner_turn, (write_q != sum_i.owner_write) && owner_waits, clk_i, rst_ni)
  `FY_COVER(c_write_phase, !write_q ##1 write_q, clk_i, rst_ni)
  `FY_COVER(c_read_phase, write_q ##1 !write_q, clk_i, rst_ni)

  // COVER POINTS
  `FY_COVER(c_write_end_no_eligible, write_q && !sum_i.write_eligible && !owner_waits, clk_i,
            rst_ni)
  `FY_COVER(c_drain_turn_writes, drain_turn && (drain_writes_q >= drain_min_i), clk_i, rst_ni)
  `FY_COVER(c_drain_turn_cycles, drain_turn && (drain_writes_q < drain_min_i), clk_i, rst_ni)
  `FY_COVER(c_drain_from_owner, drain_start && sum_i.owner_read, clk_i, rst_ni)
  `FY_COVER(c_note_at_turn, drain_turn && (rt_wait_i || rt_wait_q), clk_i, rst_ni)
  `FY_COVER(c_note_end_limit,
            note_q && (rt_wait_i || rt_wait_q) && (drain_age_q >= drain_cycles_i), clk_i, rst_ni)
  `FY_COVER(c_note_holds_drain, note_q && !window && above_high && sum_i.write_eligible, clk_i,
            rst_ni)

endmodule
