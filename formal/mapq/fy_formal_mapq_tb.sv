// Random-stimulus run of the queue formal harness with its concurrent properties bound in.
module fy_formal_mapq_tb;
  import fy_pkg::*;

  localparam int unsigned DEPTH = 4;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ctrl_cfg_t                                 cfg;
  logic                                      adm_valid;
  logic                                      adm_in_budget;
  mem_req_t                                  adm;
  logic                                      hold;
  logic                                      col_valid;
  logic         [QUEUE_IDX_W-1:0]            col_idx;
  logic                                      done_valid;
  logic         [QUEUE_IDX_W-1:0]            done_idx;
  logic                                      rearm_valid;
  logic         [QUEUE_IDX_W-1:0]            rearm_idx;
  logic                                      space_gen;
  logic                                      space_rt;
  queue_entry_t [      DEPTH-1:0]            entry;
  row_cmd_t                                  row_cmd;
  logic         [  NUM_BANKS-1:0]            bank_open;
  logic         [  NUM_BANKS-1:0][ROW_W-1:0] bank_row;

  fy_formal_mapq #(
      .DEPTH(DEPTH)
  ) u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .adm_valid_i    (adm_valid),
      .adm_i          (adm),
      .adm_in_budget_i(adm_in_budget),
      .hold_i         (hold),
      .col_valid_i    (col_valid),
      .col_idx_i      (col_idx),
      .done_valid_i   (done_valid),
      .done_idx_i     (done_idx),
      .rearm_valid_i  (rearm_valid),
      .rearm_idx_i    (rearm_idx),
      .row_cmd_i      (row_cmd),
      .bank_open_i    (bank_open),
      .bank_row_i     (bank_row),
      .space_gen_o    (space_gen),
      .space_rt_o     (space_rt),
      .entry_o        (entry)
  );

  // DRIVERS
  // Inputs are set just after each edge from the entry state of that cycle,
  // as the admission register, the scheduler and the read return would.
  int unsigned run_cycles;
  int unsigned count_admit;
  int unsigned count_write_leave;
  int unsigned count_read_leave;
  int unsigned count_rearm;
  int unsigned count_hold;
  logic        grant_q;

  function automatic logic [26:0] random_block();
    // A few rows, banks and columns, so same-block hazards are common.
    logic [BURST_ADDR_W-1:0] baddr;
    baddr        = BURST_ADDR_W'($urandom);
    baddr[26:12] = '0;
    baddr[11]    = 1'($urandom_range(0, 1));
    baddr[8:1]   = '0;
    return baddr;
  endfunction

  always @(posedge clk) begin
    int start;
    int i;
    #1;
    adm_valid = 1'b0;
    adm_in_budget = 1'b0;
    col_valid = 1'b0;
    done_valid = 1'b0;
    rearm_valid = 1'b0;
    if (rst_n) begin
      // admission, granted on last cycle's space
      if (grant_q) begin
        adm_valid     = 1'b1;
        adm           = '0;
        adm.write     = ($urandom_range(0, 99) < 45);
        adm.port      = PORT_W'($urandom);
        adm.slot      = ROB_SLOT_W'($urandom);
        adm.baddr     = random_block();
        adm.deadline  = DEADLINE_W'($urandom_range(0, 3));
        adm_in_budget = 1'($urandom_range(0, 1));
        count_admit++;
      end
      hold = ($urandom_range(0, 999) < 5) || (hold && ($urandom_range(0, 99) < 95));
      count_hold += int'(hold);

      // column pick: an eligible entry not yet issued
      if (!hold && ($urandom_range(0, 99) < 50)) begin
        start = int'($urandom_range(0, DEPTH - 1));
        for (int k = 0; k < DEPTH; k++) begin
          i = (k + start) % DEPTH;
          if (!col_valid && entry[i].valid && entry[i].eligible && !entry[i].issued) begin
            col_valid = 1'b1;
            col_idx   = QUEUE_IDX_W'(i);
            if (entry[i].write) begin
              count_write_leave++;
            end
          end
        end
      end

      // read return: done or a first failure
      if ($urandom_range(0, 99) < 40) begin
        start = int'($urandom_range(0, DEPTH - 1));
        for (int k = 0; k < DEPTH; k++) begin
          i = (k + start) % DEPTH;
          if (!done_valid && !rearm_valid && entry[i].valid && !entry[i].write &&
              entry[i].issued) begin
            if (!entry[i].retried && ($urandom_range(0, 99) < 20)) begin
              rearm_valid = 1'b1;
              rearm_idx   = QUEUE_IDX_W'(i);
              count_rearm++;
            end else begin
              done_valid = 1'b1;
              done_idx   = QUEUE_IDX_W'(i);
              count_read_leave++;
            end
          end
        end
      end
    end
  end

  // OPEN-ROW TABLE
  // The table changes at the edge that ends a pick, and the command is
  // broadcast in the next cycle, as the scheduler drives them. Rows 0 and 1
  // are the two rows the requests use.
  always @(posedge clk) begin
    int bank;
    #1;
    if (!rst_n) begin
      row_cmd   = '0;
      bank_open = '0;
      bank_row  = '0;
    end else begin
      row_cmd = '0;
      bank    = $urandom_range(0, NUM_BANKS - 1);
      if ($urandom_range(0, 99) < 20) begin
        row_cmd.valid = 1'b1;
        if ($urandom_range(0, 19) == 0) begin
          row_cmd.cmd     = CMD_PREAB;
          row_cmd.bank_oh = '1;
          bank_open       = '0;
        end else if (bank_open[bank]) begin
          row_cmd.cmd     = CMD_PRE;
          row_cmd.bank_oh = NUM_BANKS'(1) << bank;
          bank_open[bank] = 1'b0;
        end else begin
          row_cmd.cmd     = CMD_ACT;
          row_cmd.bank_oh = NUM_BANKS'(1) << bank;
          row_cmd.row     = ROW_W'($urandom_range(0, 1));
          bank_open[bank] = 1'b1;
          bank_row[bank]  = row_cmd.row;
        end
      end
    end
  end

  // The grant needs space in the cycle it is made.
  always @(negedge clk) begin
    grant_q <= rst_n && space_rt && ($urandom_range(0, 99) < 60);
  end

  // RUN
  initial begin
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 20000;
    end
    count_admit          = 0;
    count_write_leave    = 0;
    count_read_leave     = 0;
    count_rearm          = 0;
    count_hold           = 0;
    cfg                  = '0;
    cfg.hash_en          = 1'($urandom_range(0, 1));
    cfg.urgent_thresh    = 8'd2;
    cfg.queue_wait_bound = 16'd40;
    adm_valid            = 1'b0;
    adm                  = '0;
    hold                 = 1'b0;
    col_valid            = 1'b0;
    col_idx              = '0;
    done_valid           = 1'b0;
    done_idx             = '0;
    rearm_valid          = 1'b0;
    rearm_idx            = '0;
    row_cmd              = '0;
    bank_open            = '0;
    bank_row             = '0;
    grant_q              = 1'b0;
    rst_n                = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // Two resets in mid-traffic.
    for (int unsigned c = 0; c < run_cycles; c++) begin
      @(posedge clk);
      if ((c == run_cycles / 3) || (c == 2 * run_cycles / 3)) begin
        rst_n = 1'b0;
        repeat (2) @(posedge clk);
        rst_n = 1'b1;
      end
    end

    $display("queue: admitted %0d, writes left %0d, reads left %0d, re-armed %0d, hold cycles %0d",
             count_admit, count_write_leave, count_read_leave, count_rearm, count_hold);
    if ((count_admit == 0) || (count_write_leave == 0) || (count_read_leave == 0) ||
        (count_rearm == 0) || (count_hold == 0)) begin
      $display("TEST FAILED: a queue event never appeared");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
