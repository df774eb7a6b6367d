// Unit testbench for read return, retry and the error window.
`timescale 1ns / 1ps

module tb_fy_rdret;
  import fy_pkg::*;

  // PARAMETERS
  parameter int unsigned DEPTH = QUEUE_DEPTH;

  localparam int unsigned Period = 10;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned DrainLimit = 2000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(Period / 2) clk = ~clk;

  // DUT
  ctrl_cfg_t                      cfg;
  logic         [       SP_W-1:0] cur_sp;
  logic                           tag_valid;
  logic         [QUEUE_IDX_W-1:0] tag_idx;
  queue_entry_t [      DEPTH-1:0] entry;
  logic                           phy_rd_valid;
  logic         [ AXI_DATA_W-1:0] phy_rd_data;
  logic                           phy_rd_err;
  logic                           done_valid;
  logic         [QUEUE_IDX_W-1:0] done_idx;
  logic                           rearm_valid;
  logic         [QUEUE_IDX_W-1:0] rearm_idx;
  logic                           rob_wr_valid;
  rob_wr_t                        rob_wr;
  logic                           inflight;
  logic                           step_down;
  logic                           err_at_floor;
  logic         [           15:0] err_count;
  logic         [           31:0] err_total;

  fy_rdret #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .cur_sp_i      (cur_sp),
      .tag_valid_i   (tag_valid),
      .tag_idx_i     (tag_idx),
      .entry_i       (entry),
      .phy_rd_valid_i(phy_rd_valid),
      .phy_rd_data_i (phy_rd_data),
      .phy_rd_err_i  (phy_rd_err),
      .done_valid_o  (done_valid),
      .done_idx_o    (done_idx),
      .rearm_valid_o (rearm_valid),
      .rearm_idx_o   (rearm_idx),
      .rob_wr_valid_o(rob_wr_valid),
      .rob_wr_o      (rob_wr),
      .inflight_o    (inflight),
      .step_down_o   (step_down),
      .err_at_floor_o(err_at_floor),
      .err_count_o   (err_count),
      .err_total_o   (err_total)
  );

  // ERRORS
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  function automatic void error(input string message);
    errors++;
    if (errors <= MaxErrors) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // QUEUE AND PHY EMULATION
  // The entries change as the command queue would: a tag marks the read
  // issued, and done or re-arm from the design take effect at the next edge.
  typedef struct packed {
    int unsigned           idx;
    longint unsigned       due;
    logic                  err;
    logic [AXI_DATA_W-1:0] data;
  } phy_read_t;

  typedef struct packed {
    logic                  done;
    logic                  rearm;
    int unsigned           idx;
    logic                  rob;
    logic [PORT_W-1:0]     port;
    logic [ROB_SLOT_W-1:0] slot;
    logic                  err;
    logic [AXI_DATA_W-1:0] data;
  } expect_t;

  queue_entry_t state                                                   [DEPTH];
  phy_read_t    phy_queue                                               [    $];
  int unsigned  tags;  // issued reads not yet returned
  expect_t      expected;

  // error window model
  int unsigned  window_pos;  // cycles into the current window
  int unsigned  window_errors;
  bit           window_excess;
  bit           expect_step_down;
  bit           floor;

  // TEST SETTINGS
  string        test_name = "random";
  int unsigned  cycles = 20000;
  int unsigned  alloc_percent = 50;
  int unsigned  write_percent = 20;
  int unsigned  issue_percent = 60;
  int unsigned  err_percent = 10;
  int unsigned  min_latency = 2;
  int unsigned  max_latency = 20;
  int unsigned  sp_change_percent = 1;
  int unsigned  phase_period = 800;
  int unsigned  reset_percent = 0;

  // STATISTICS
  int unsigned  rob_writes = 0;
  int unsigned  rob_errors = 0;
  int unsigned  rearms = 0;
  int unsigned  step_downs = 0;
  int unsigned  floor_sets = 0;
  int unsigned  floor_clears = 0;
  int unsigned  floor_steps = 0;  // windows over the threshold at SP2
  int unsigned  floor_runs = 0;  // such windows right after another one
  bit           last_window_excess = 1'b0;
  int unsigned  full_cycles = 0;
  int unsigned  resets_done = 0;
  int unsigned  checks = 0;
  int unsigned  total_errors = 0;  // read errors since reset

  function automatic void model_reset();
    for (int i = 0; i < DEPTH; i++) begin
      state[i] = '0;
    end
    phy_queue.delete();
    tags = 0;
    expected = '0;
    window_pos = 0;
    window_errors = 0;
    window_excess = 1'b0;
    expect_step_down = 1'b0;
    floor = 1'b0;
    last_window_excess = 1'b0;
    total_errors = 0;
  endfunction

  function automatic int unsigned window_length();
    return (cfg.err_window == '0) ? 1 : int'(cfg.err_window);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_data();
    logic [AXI_DATA_W-1:0] data;
    for (int w = 0; w < AXI_DATA_W / 32; w++) begin
      data[w*32+:32] = $urandom;
    end
    return data;
  endfunction

  // CHECKS
  task automatic check_outputs();
    bit expect_inflight;

    checks++;
    if ((done_valid !== expected.done) || (rearm_valid !== expected.rearm) ||
        (rob_wr_valid !== expected.rob)) begin
      error($sformatf(
            "done %b rearm %b rob %b, expected %b %b %b",
            done_valid,
            rearm_valid,
            rob_wr_valid,
            expected.done,
            expected.rearm,
            expected.rob
            ));
    end else begin
      if (expected.done && (int'(done_idx) != expected.idx)) begin
        error($sformatf("done for entry %0d, expected %0d", done_idx, expected.idx));
      end
      if (expected.rearm && (int'(rearm_idx) != expected.idx)) begin
        error($sformatf("re-arm for entry %0d, expected %0d", rearm_idx, expected.idx));
      end
      if (expected.rob) begin
        if ((rob_wr.port !== expected.port) || (rob_wr.slot !== expected.slot) ||
            (rob_wr.err !== expected.err)) begin
          error($sformatf(
                "ROB write port %0d slot %0d err %b, expected %0d %0d %b",
                rob_wr.port,
                rob_wr.slot,
                rob_wr.err,
                expected.port,
                expected.slot,
                expected.err
                ));
        end
        if (!expected.err && (rob_wr.data !== expected.data)) begin
          error("ROB write data differs from the PHY data");
        end
      end
    end
    expect_inflight = (tags != 0) || expected.done || expected.rearm;
    if (inflight !== expect_inflight) begin
      error($sformatf("inflight %b, expected %b", inflight, expect_inflight));
    end
    if (int'(err_count) != window_errors) begin
      error($sformatf("error count %0d, expected %0d", err_count, window_errors));
    end
    if (err_total != total_errors) begin
      error($sformatf("error total %0d, expected %0d", err_total, total_errors));
    end
    if (step_down !== expect_step_down) begin
      error($sformatf("step_down %b, expected %b", step_down, expect_step_down));
    end
    if (err_at_floor !== floor) begin
      error($sformatf("err_at_floor %b, expected %b", err_at_floor, floor));
    end
  endtask

  // ONE CYCLE
  // At the falling edge the registered outputs are checked, the inputs for
  // the coming edge are chosen, and the model moves past that edge.
  task automatic cycle_step(input bit issue_ok, input bit alloc_ok, input bit force_tag);
    int unsigned candidates[$];
    int unsigned free[$];
    bit pop;
    bit push;
    int unsigned push_idx;
    phy_read_t ret;
    expect_t next_expected;
    bit error_now;

    check_outputs();
    if ($urandom_range(99) < sp_change_percent) begin
      cur_sp = SP_W'($urandom_range(2));
    end

    // PHY return
    pop = (phy_queue.size() != 0) && (phy_queue[0].due <= cycle);
    ret = '0;
    if (pop) begin
      ret = phy_queue.pop_front();
    end

    // tag for a waiting read
    for (int i = 0; i < DEPTH; i++) begin
      if (state[i].valid && !state[i].write && !state[i].issued) begin
        candidates.push_back(i);
      end
    end
    push = (candidates.size() != 0) && issue_ok &&
        (force_tag || ($urandom_range(99) < issue_percent));
    push_idx = push ? candidates[$urandom_range(candidates.size()-1)] : 0;

    // drive
    tag_valid = push;
    tag_idx = QUEUE_IDX_W'(push_idx);
    phy_rd_valid = pop;
    phy_rd_err = pop ? ret.err : 1'($urandom_range(1));
    phy_rd_data = pop ? ret.data : random_data();
    for (int i = 0; i < DEPTH; i++) begin
      entry[i] = state[i];
    end

    // expected outputs after the edge
    next_expected = '0;
    if (pop) begin
      next_expected.idx = ret.idx;
      if (ret.err && !state[ret.idx].retried) begin
        next_expected.rearm = 1'b1;
        rearms++;
      end else begin
        next_expected.done = 1'b1;
        next_expected.rob  = 1'b1;
        next_expected.port = state[ret.idx].port;
        next_expected.slot = state[ret.idx].slot;
        next_expected.err  = ret.err;
        next_expected.data = ret.data;
        rob_writes++;
        rob_errors += ret.err ? 1 : 0;
      end
    end

    // error window
    error_now = pop && ret.err;
    expect_step_down = 1'b0;
    if (error_now) begin
      window_errors++;
      total_errors++;
    end
    // One step-down request for every window over the threshold, at SP2 too
    if ((window_errors > int'(cfg.err_thresh)) && !window_excess) begin
      window_excess = 1'b1;
      expect_step_down = 1'b1;
      step_downs++;
      if (cur_sp == SP2) begin
        floor_sets += floor ? 0 : 1;
        floor = 1'b1;
        floor_steps++;
        floor_runs += last_window_excess ? 1 : 0;
      end
    end
    window_pos++;
    if (window_pos >= window_length()) begin
      if (!window_excess) begin
        floor_clears += floor ? 1 : 0;
        floor = 1'b0;
      end
      last_window_excess = window_excess;
      window_pos = 0;
      window_errors = 0;
      window_excess = 1'b0;
    end

    // entries after the edge, where outputs seen now take effect
    for (int i = 0; i < DEPTH; i++) begin
      if (!state[i].valid) begin
        free.push_back(i);
      end
    end
    if (expected.done) begin
      state[expected.idx].valid = 1'b0;
    end
    if (expected.rearm) begin
      state[expected.idx].issued  = 1'b0;
      state[expected.idx].retried = 1'b1;
    end
    if (push) begin
      longint unsigned due;

      state[push_idx].issued = 1'b1;
      due = cycle + longint'($urandom_range(min_latency, max_latency));
      if ((phy_queue.size() != 0) && (phy_queue[$].due >= due)) begin
        due = phy_queue[$].due + 1;
      end
      phy_queue.push_back('{idx: push_idx, due: due, err: ($urandom_range(99) < err_percent),
                          data: random_data()});
    end
    tags = tags + (push ? 1 : 0) - (pop ? 1 : 0);
    full_cycles += (tags == DEPTH) ? 1 : 0;
    expected = next_expected;

    // writes leave at their WR, which this unit never sees
    for (int i = 0; i < DEPTH; i++) begin
      if (state[i].valid && state[i].write && ($urandom_range(99) < 10)) begin
        state[i].valid = 1'b0;
      end
    end
    if (alloc_ok && (free.size() != 0) && ($urandom_range(99) < alloc_percent)) begin
      int unsigned n;

      n = free[$urandom_range(free.size()-1)];
      state[n] = '0;
      state[n].valid = 1'b1;
      state[n].write = $urandom_range(99) < write_percent;
      state[n].port = PORT_W'($urandom);
      state[n].slot = ROB_SLOT_W'($urandom);
      state[n].row = ROW_W'($urandom);
    end

    @(negedge clk);
    cycle++;
  endtask

  // RESET
  // The reset lands between edges, and the first cycle after it carries a
  // tag for a read.
  task automatic reset_in_traffic();
    int unsigned hold;

    #(Period / 4);
    rst_n = 1'b0;
    tag_valid = 1'b0;
    phy_rd_valid = 1'b0;
    model_reset();
    resets_done++;
    hold = $urandom_range(1, 4);
    for (int h = 0; h < hold; h++) begin
      @(negedge clk);
      cycle++;
      if (done_valid || rearm_valid || rob_wr_valid || inflight || step_down || err_at_floor ||
          (err_count != '0) || (err_total != '0)) begin
        error("outputs not cleared by reset");
      end
    end
    rst_n = 1'b1;
    state[0].valid = 1'b1;
    state[0].port = PORT_W'($urandom);
    state[0].slot = ROB_SLOT_W'($urandom);
    cycle_step(1'b1, 1'b1, 1'b1);
  endtask

  task automatic drain();
    int unsigned waited = 0;

    while (((tags != 0) || expected.done || expected.rearm) && (waited < DrainLimit)) begin
      cycle_step(1'b1, 1'b0, 1'b0);
      waited++;
    end
    check_outputs();
    if (tags != 0) begin
      error("reads still in flight after the drain");
    end
  endtask

  // RANDOM TRAFFIC
  task automatic new_phase();
    case ($urandom_range(
        3
    ))
      0: begin  // long latency fills the tag FIFO
        alloc_percent = 90;
        issue_percent = 95;
        min_latency   = 40;
        max_latency   = 120;
      end
      1: begin  // error burst
        err_percent = 60;
        min_latency = 2;
        max_latency = 10;
      end
      default: begin
        alloc_percent = $urandom_range(20, 90);
        issue_percent = $urandom_range(20, 90);
        err_percent   = $urandom_range(0, 20);
        min_latency   = 2;
        max_latency   = $urandom_range(2, 30);
      end
    endcase
  endtask

  task automatic run_random();
    int unsigned reset_at = 0;

    for (int unsigned c = 0; c < cycles; c++) begin
      if ((c % phase_period) == 0) begin
        new_phase();
        reset_at = ($urandom_range(99) < reset_percent) ? c + $urandom_range(1, phase_period - 1) :
            0;
      end
      if ((reset_at != 0) && (c == reset_at)) begin
        reset_in_traffic();
      end
      cycle_step(1'b1, 1'b1, 1'b0);
    end
    drain();
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", cycles));

    cfg = '0;
    cfg.err_window = 24'($urandom_range(20, 400));
    cfg.err_thresh = 16'($urandom_range(0, 6));
    cur_sp = SP0;
    tag_valid = 1'b0;
    tag_idx = '0;
    phy_rd_valid = 1'b0;
    phy_rd_err = 1'b0;
    phy_rd_data = '0;
    entry = '0;
    model_reset();

    case (test_name)
      "random": begin
      end
      "window": begin
        cfg.err_window = 24'($urandom_range(30, 80));
        cfg.err_thresh = 16'($urandom_range(1, 3));
        sp_change_percent = 3;
      end
      "window1": begin
        cfg.err_window = ($urandom_range(1) == 0) ? 24'd0 : 24'd1;
        cfg.err_thresh = 16'd0;
        sp_change_percent = 3;
      end
      "window_floor": begin
        cfg.err_window = 24'($urandom_range(20, 60));
        cfg.err_thresh = 16'($urandom_range(0, 2));
        cur_sp = SP2;
        sp_change_percent = 0;
      end
      "reset": begin
        reset_percent = 70;
      end
      "orphan": begin
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("test %s depth %0d window %0d thresh %0d", test_name, DEPTH, cfg.err_window,
             cfg.err_thresh);

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "orphan") begin
      // A return with no tag must stop the run on the design's assertion.
      phy_rd_valid = 1'b1;
      @(negedge clk);
      phy_rd_valid = 1'b0;
      repeat (3) @(negedge clk);
      $display("TEST FAILED: return without a tag was not flagged");
      $finish;
    end

    run_random();

    $display("ROB writes %0d with error %0d, re-arms %0d, step-downs %0d", rob_writes, rob_errors,
             rearms, step_downs);
    $display("floor set %0d cleared %0d, full tag FIFO cycles %0d, resets %0d", floor_sets,
             floor_clears, full_cycles, resets_done);
    $display("windows over the threshold at SP2 %0d, of them after another %0d", floor_steps,
             floor_runs);

    // the run must have exercised what it is named for
    if ((rob_writes == 0) || (rob_errors == 0) || (rearms == 0)) begin
      error("no ROB write, no second failure or no re-arm was seen");
    end
    if ((test_name == "random") && (full_cycles == 0)) begin
      error("the tag FIFO never filled");
    end
    if ((test_name inside {"window", "window1"}) &&
        ((step_downs == 0) || (floor_sets == 0) || (floor_clears == 0))) begin
      error("window test missed a step-down, a floor set or a floor clear");
    end
    if ((test_name == "window_floor") && (floor_runs < 3)) begin
      error("fewer than three windows over the threshold right after another at SP2");
    end
    if ((test_name == "reset") && (resets_done == 0)) begin
      error("reset test saw no reset");
    end

    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
