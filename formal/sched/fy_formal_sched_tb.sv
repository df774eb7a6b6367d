// Random-stimulus run of the scheduler formal harness with its concurrent properties bound in.
module fy_formal_sched_tb;
  import fy_pkg::*;

  localparam int unsigned DEPTH = 4;
  localparam int unsigned BANK_A = 3;  // bank group 0
  localparam int unsigned BANK_B = 6;  // bank group 1
  localparam int unsigned READ_LATENCY_MAX = 12;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // HARNESS INPUTS
  timing_t                                   timing;
  ctrl_cfg_t                                 cfg;
  port_cfg_t    [  MAX_PORTS-1:0]            port_cfg;
  queue_entry_t [      DEPTH-1:0]            entry;
  logic         [      DEPTH-1:0][DEPTH-1:0] older;
  logic         [  QUEUE_IDX_W:0]            write_count;
  logic                                      rt_wait;
  logic                                      ref_pending;
  logic                                      ref_urgent;
  logic                                      ref_pullin;
  logic         [     BANK_W-1:0]            ref_bank;
  logic                                      ref_all;
  logic                                      hold;
  logic                                      ref_hold;
  logic                                      inj_valid;
  phy_cmd_t                                  inj_cmd;
  logic                                      col_valid;
  logic         [QUEUE_IDX_W-1:0]            col_idx;
  logic                                      inj_ready;
  phy_cmd_t     [            1:0]            phy_cmd;

  fy_formal_sched #(
      .DEPTH (DEPTH),
      .BANK_A(BANK_A),
      .BANK_B(BANK_B)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .timing_i     (timing),
      .cfg_i        (cfg),
      .port_cfg_i   (port_cfg),
      .entry_i      (entry),
      .older_i      (older),
      .write_count_i(write_count),
      .rt_wait_i    (rt_wait),
      .ref_pending_i(ref_pending),
      .ref_urgent_i (ref_urgent),
      .ref_pullin_i (ref_pullin),
      .ref_bank_i   (ref_bank),
      .ref_all_i    (ref_all),
      .hold_i       (hold),
      .ref_hold_i   (ref_hold),
      .inj_valid_i  (inj_valid),
      .inj_cmd_i    (inj_cmd),
      .col_valid_o  (col_valid),
      .col_idx_o    (col_idx),
      .inj_ready_o  (inj_ready),
      .phy_cmd_o    (phy_cmd)
  );

  function automatic timing_t random_table();
    timing_t table_value;
    table_value = '0;
    table_value.t_rcd = TIMER_W'($urandom_range(0, 9));
    table_value.t_rp = TIMER_W'($urandom_range(0, 9));
    table_value.t_ras = TIMER_W'($urandom_range(0, 20));
    table_value.t_rtp = TIMER_W'($urandom_range(0, 6));
    table_value.t_wr = TIMER_W'($urandom_range(0, 12));
    table_value.t_rrd = TIMER_W'($urandom_range(0, 5));
    table_value.t_faw = TIMER_W'($urandom_range(0, 24));
    table_value.t_ccd_s = TIMER_W'($urandom_range(0, 3));
    table_value.t_ccd_l = TIMER_W'($urandom_range(0, 5));
    table_value.t_wtr = TIMER_W'($urandom_range(0, 8));
    table_value.t_rtw = TIMER_W'($urandom_range(0, 8));
    table_value.t_rfcpb = TIMER_W'($urandom_range(0, 30));
    table_value.t_rfcab = TIMER_W'($urandom_range(0, 60));
    table_value.t_pbr2pbr = TIMER_W'($urandom_range(0, 10));
    table_value.t_mrw = TIMER_W'($urandom_range(0, 5));
    table_value.t_mrd = TIMER_W'($urandom_range(0, 5));
    table_value.t_xp = TIMER_W'($urandom_range(0, 4));
    table_value.t_cke = TIMER_W'($urandom_range(0, 4));
    table_value.t_xsr = TIMER_W'($urandom_range(0, 40));
    table_value.t_sr = TIMER_W'($urandom_range(0, 8));
    table_value.t_refipb = REFI_W'(200);
    return table_value;
  endfunction

  // QUEUE MODEL
  // Entries stay put until their own column command, and reads leave a few
  // cycles after their RD, as in the command queue.
  int unsigned stamp_q            [DEPTH];
  int unsigned read_wait_q        [DEPTH];
  int unsigned next_stamp;
  longint      cycle;
  int unsigned resets_left;
  int unsigned inj_wait;
  int unsigned sequence_step;
  int unsigned count_act;
  int unsigned count_pre;
  int unsigned count_rd;
  int unsigned count_wr;
  int unsigned count_preab;
  int unsigned count_sre;
  int unsigned count_srx;
  int unsigned count_table_change;
  int unsigned run_cycles;

  always_comb begin
    write_count = '0;
    for (int i = 0; i < DEPTH; i++) begin
      write_count += (QUEUE_IDX_W + 1)'(entry[i].valid && entry[i].write);
      for (int j = 0; j < DEPTH; j++) begin
        older[i][j] = entry[i].valid && entry[j].valid && (stamp_q[j] < stamp_q[i]);
      end
    end
  end

  task automatic new_entry(input int i);
    entry[i]          = '0;
    entry[i].valid    = 1'b1;
    entry[i].write    = ($urandom_range(0, 99) < 40);
    entry[i].eligible = ($urandom_range(0, 99) < 85);
    entry[i].urgent   = ($urandom_range(0, 99) < 10);
    entry[i].port     = PORT_W'($urandom_range(0, MAX_PORTS - 1));
    entry[i].slot     = ROB_SLOT_W'($urandom);
    entry[i].bank     = BA_W'($urandom_range(0, 1));  // bit 0 picks the bank in the harness
    entry[i].row      = ROW_W'($urandom_range(0, 1));
    entry[i].col      = COL_W'($urandom);
    stamp_q[i]        = next_stamp;
    next_stamp++;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      entry     <= '0;
      inj_valid <= 1'b0;
      inj_wait      = 0;
      sequence_step = 0;
    end else begin
      // queue
      for (int i = 0; i < DEPTH; i++) begin
        if (col_valid && (col_idx == QUEUE_IDX_W'(i))) begin
          if (entry[i].write) begin
            entry[i].valid = 1'b0;
          end else begin
            entry[i].issued = 1'b1;
            read_wait_q[i]  = $urandom_range(2, READ_LATENCY_MAX);
          end
        end else if (entry[i].valid && entry[i].issued) begin
          if (read_wait_q[i] <= 1) begin
            entry[i].valid = 1'b0;
          end else begin
            read_wait_q[i]--;
          end
        end else if (entry[i].valid) begin
          if (!entry[i].eligible && ($urandom_range(0, 99) < 20)) begin
            entry[i].eligible = 1'b1;
          end
          if (!entry[i].urgent && ($urandom_range(0, 999) < 5)) begin
            entry[i].urgent = 1'b1;
          end
        end else if ($urandom_range(0, 99) < 35) begin
          new_entry(i);
        end
      end

      // refresh requests
      if ($urandom_range(0, 99) < 5) begin
        ref_pending <= ($urandom_range(0, 99) < 40);
        ref_urgent  <= ($urandom_range(0, 99) < 15);
        ref_pullin  <= ($urandom_range(0, 99) < 50);
        ref_bank    <= BANK_W'($urandom_range(0, 1));
      end
      ref_all <= ($urandom_range(0, 999) < 3) || (ref_all && ($urandom_range(0, 99) < 95));
      rt_wait <= ($urandom_range(0, 99) < 5) || (rt_wait && ($urandom_range(0, 99) < 90));
      hold    <= ($urandom_range(0, 999) < 4) || (hold && ($urandom_range(0, 99) < 97));
      ref_hold <= ($urandom_range(0, 999) < 4) || (ref_hold && ($urandom_range(0, 99) < 97));

      // sequencer: PREAB, SRE, table change, SRX, and now and then MRW or power-down
      if (inj_valid) begin
        inj_wait++;
        if (inj_ready || ((inj_wait > 400) && !(inj_cmd.cmd inside {CMD_SRX, CMD_PDX}))) begin
          inj_valid <= 1'b0;
          inj_wait = 0;
          if (inj_ready) begin
            sequence_step++;
          end else begin
            sequence_step = 0;
          end
        end
      end else if (sequence_step == 1) begin
        inj_valid <= 1'b1;
        inj_cmd <= '0;
        inj_cmd.cmd <= CMD_SRE;
      end else if ((sequence_step == 2) && u_harness.in_sr && ($urandom_range(0, 99) < 10)) begin
        timing <= random_table();
        count_table_change++;
        sequence_step = 3;
      end else if ((sequence_step == 3) && ($urandom_range(0, 99) < 30)) begin
        inj_valid <= 1'b1;
        inj_cmd <= '0;
        inj_cmd.cmd <= CMD_SRX;
      end else if (sequence_step == 4) begin
        sequence_step = 0;
      end else if ((sequence_step == 0) && ($urandom_range(0, 999) < 3)) begin
        inj_valid <= 1'b1;
        inj_cmd <= '0;
        inj_cmd.cmd <= CMD_PREAB;
      end else if ((sequence_step == 0) && ($urandom_range(0, 999) < 2)) begin
        inj_valid <= 1'b1;
        inj_cmd <= phy_cmd_t'($urandom);
        inj_cmd.cmd <= CMD_MRW;
        sequence_step = 10;
      end else if ((sequence_step == 0) && ($urandom_range(0, 999) < 2)) begin
        inj_valid <= 1'b1;
        inj_cmd <= '0;
        inj_cmd.cmd <= CMD_PDE;
        sequence_step = 20;
      end else if ((sequence_step == 21) && ($urandom_range(0, 99) < 10)) begin
        inj_valid <= 1'b1;
        inj_cmd <= '0;
        inj_cmd.cmd <= CMD_PDX;
      end else if ((sequence_step == 11) || (sequence_step == 22)) begin
        sequence_step = 0;
      end
    end
  end

  // COMMAND COUNTS
  always @(posedge clk) begin
    if (rst_n) begin
      count_act += int'(phy_cmd[0].cmd == CMD_ACT);
      count_pre += int'(phy_cmd[0].cmd == CMD_PRE);
      count_preab += int'(phy_cmd[0].cmd == CMD_PREAB);
      count_sre += int'(phy_cmd[0].cmd == CMD_SRE);
      count_srx += int'(phy_cmd[0].cmd == CMD_SRX);
      count_rd += int'(phy_cmd[1].cmd == CMD_RD);
      count_wr += int'(phy_cmd[1].cmd == CMD_WR);
    end
  end

  // RUN
  initial begin
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 20000;
    end
    cycle                = 0;
    next_stamp           = 0;
    count_act            = 0;
    count_pre            = 0;
    count_rd             = 0;
    count_wr             = 0;
    count_preab          = 0;
    count_sre            = 0;
    count_srx            = 0;
    count_table_change   = 0;
    timing               = random_table();
    cfg                  = '0;
    cfg.wr_high          = QUEUE_IDX_W'($urandom_range(1, 3));
    cfg.wr_low           = QUEUE_IDX_W'($urandom_range(0, 1));
    cfg.drain_min        = QUEUE_IDX_W'($urandom_range(1, 2));
    cfg.drain_cycles     = 8'($urandom_range(4, 16));
    cfg.idle_close       = 8'($urandom_range(0, 20));
    cfg.queue_wait_bound = 16'($urandom_range(0, 1) * 64);
    port_cfg             = '0;
    for (int p = 0; p < MAX_PORTS; p++) begin
      port_cfg[p].hit_cap = 6'($urandom_range(1, 8));
    end
    entry       = '0;
    ref_pending = 1'b0;
    ref_urgent  = 1'b0;
    ref_pullin  = 1'b0;
    ref_bank    = '0;
    ref_all     = 1'b0;
    rt_wait     = 1'b0;
    hold        = 1'b0;
    ref_hold    = 1'b0;
    inj_valid   = 1'b0;
    inj_cmd     = '0;
    rst_n       = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Two controller resets in mid-traffic.
    resets_left = 2;
    for (int unsigned c = 0; c < run_cycles; c++) begin
      @(posedge clk);
      if ((resets_left != 0) && (c == run_cycles * (3 - resets_left) / 3)) begin
        #1 rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #1 rst_n = 1'b1;
        resets_left--;
      end
    end

    $display("commands: ACT %0d PRE %0d PREAB %0d RD %0d WR %0d SRE %0d SRX %0d, table changes %0d",
             count_act, count_pre, count_preab, count_rd, count_wr, count_sre, count_srx,
             count_table_change);
    if ((count_act == 0) || (count_pre == 0) || (count_rd == 0) || (count_wr == 0) ||
        (count_preab == 0) || (count_sre == 0) || (count_table_change == 0)) begin
      $display("TEST FAILED: a command class never appeared");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
