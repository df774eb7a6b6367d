// Types and helpers private to the command scheduler.
package fy_sched_pkg;
  import fy_pkg::*;

  localparam int unsigned STREAK_W = 6;
  localparam int unsigned IDLE_W = 8;
  localparam int unsigned FAW_SLOTS = 4;
  localparam int unsigned NUM_BG = 1 << BG_W;
  localparam int unsigned ACT_TO_PRE_MIN = 3;  // cycles, covers the stage-one lag

  // STAGE ONE RESULTS
  // Per-bank summary of the registered winner vectors. Entry fields are read
  // only after the stage-two pick, through the vectors themselves.
  typedef struct packed {
    logic              first_valid;
    logic              first_urgent;
    logic [PORT_W-1:0] first_port;
    logic              miss_valid;
    logic              miss_urgent;
    logic              miss_forcing;   // an urgent miss that may close a row of hits
    logic              urgent_any;     // an urgent miss of either direction
    logic              miss_write;
    logic              older_miss;     // a miss older than the first hit
    logic              any_hit;        // hit for this direction, or the row's owner
    logic              any_hit_other;  // hit for the other direction
    logic              any_entry;
    logic              oldest_hit;     // holds the oldest hit of the channel
    logic              oldest_miss;    // holds the oldest miss of the channel
  } sched_cand_t;

  // DIRECTION INPUTS
  typedef struct packed {
    logic read_eligible;
    logic write_eligible;
    logic urgent_read;
    logic urgent_write;
    logic oldest_read_blocked;
    logic read_blocked;
    logic owner_read;  // oldest owner of an open row is a read
    logic owner_write;  // oldest owner of an open row is a write
    logic turn_reads_left;  // a read urgent at the last drain turn waits
  } sched_dir_sum_t;

  // BANK STATE
  typedef struct packed {
    logic                   open;
    logic [ROW_W-1:0]       row;
    logic                   act_ready;     // ACT or REFpb allowed
    logic                   col_ready;     // tRCD met
    logic                   pre_ready;     // tRAS, tRTP and tWR met
    logic [STREAK_W-1:0]    streak;
    logic                   idle;          // open and untouched for the idle-close time
    logic                   reserved;      // next ACT belongs to a forcing miss
    logic [ROW_W-1:0]       reserved_row;
    logic [QUEUE_IDX_W-1:0] reserved_idx;
  } sched_bank_t;

  // CHANNEL READINESS
  typedef struct packed {
    logic              act_ok;    // tRRD and tFAW
    logic              rd_ok;     // tWTR
    logic              wr_ok;     // tRTW
    logic [NUM_BG-1:0] ccd_ok;    // tCCD_S and tCCD_L per bank group
    logic              refpb_ok;  // tpbR2pbR
    logic              any_ok;    // tRFCab, tXP, tXSR
    logic              mrd_ok;    // tMRD
    logic              mrw_ok;    // tMRW
    logic              exit_ok;   // tCKE, tSR
  } sched_ready_t;

  typedef enum logic [1:0] {
    PWR_ACTIVE       = 2'd0,
    PWR_DOWN         = 2'd1,
    PWR_SELF_REFRESH = 2'd2
  } sched_power_e;

  // ISSUED COMMANDS
  typedef struct packed {
    logic              valid;
    logic              write;
    logic [BANK_W-1:0] bank;   // {bg, bank}
  } sched_col_issue_t;

  typedef struct packed {
    logic                   valid;
    phy_cmd_e               cmd;
    logic [BANK_W-1:0]      bank;
    logic [ROW_W-1:0]       row;
    logic                   reserve;  // PRE forced by a forcing miss
    logic [QUEUE_IDX_W-1:0] idx;      // miss served by an ACT or PRE from the queue
    logic                   own;      // ACT opens the row for the entry idx
  } sched_row_issue_t;

  // A programmed value of 0 acts as 1, so both load a counter with zero.
  function automatic logic [TIMER_W-1:0] timer_load(input logic [TIMER_W-1:0] value);
    return (value == '0) ? '0 : value - 1'b1;
  endfunction

  function automatic logic [TIMER_W-1:0] timer_next(input logic [TIMER_W-1:0] count,
                                                    input logic [TIMER_W-1:0] load);
    logic [TIMER_W-1:0] decremented;
    decremented = (count == '0) ? '0 : count - 1'b1;
    return (load > decremented) ? load : decremented;
  endfunction

endpackage
