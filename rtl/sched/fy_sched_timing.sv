// Channel-wide command timers and device power state.
module fy_sched_timing
  import fy_pkg::*;
  import fy_sched_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    // Bank parameters and the bank and row of a row command are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_t          timing_i,
    input  sched_row_issue_t row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sched_col_issue_t col_i,
    output sched_ready_t     ready_o,
    output sched_power_e     power_o
);

  `include "fy_assert.svh"

  logic         [          TIMER_W-1:0]              rrd_count_q;
  logic         [        FAW_SLOTS-1:0][TIMER_W-1:0] faw_count_q;
  logic         [$clog2(FAW_SLOTS)-1:0]              faw_slot_q;
  logic         [           NUM_BG-1:0][TIMER_W-1:0] ccd_count_q;
  logic         [          TIMER_W-1:0]              wtr_count_q;
  logic         [          TIMER_W-1:0]              rtw_count_q;
  logic         [          TIMER_W-1:0]              refpb_count_q;
  logic         [          TIMER_W-1:0]              any_count_q;
  logic         [          TIMER_W-1:0]              mrd_count_q;
  logic         [          TIMER_W-1:0]              mrw_count_q;
  logic         [          TIMER_W-1:0]              exit_count_q;
  sched_power_e                                      power_q;

  logic                                              act;
  logic                                              rd;
  logic                                              wr;
  logic         [             BG_W-1:0]              col_bg;
  logic         [          TIMER_W-1:0]              rrd_load;
  logic         [           NUM_BG-1:0][TIMER_W-1:0] ccd_load;
  logic         [          TIMER_W-1:0]              wtr_load;
  logic         [          TIMER_W-1:0]              rtw_load;
  logic         [          TIMER_W-1:0]              refpb_load;
  logic         [          TIMER_W-1:0]              any_load;
  logic         [          TIMER_W-1:0]              mrd_load;
  logic         [          TIMER_W-1:0]              mrw_load;
  logic         [          TIMER_W-1:0]              exit_load;

  assign act    = row_i.valid && (row_i.cmd == CMD_ACT);
  assign rd     = col_i.valid && !col_i.write;
  assign wr     = col_i.valid && col_i.write;
  assign col_bg = col_i.bank[BANK_W-1-:BG_W];

  // TIMER LOADS
  always_comb begin
    rrd_load = act ? timer_load(timing_i.t_rrd) : '0;
    wtr_load = wr ? timer_load(timing_i.t_wtr) : '0;
    rtw_load = rd ? timer_load(timing_i.t_rtw) : '0;

    for (int g = 0; g < NUM_BG; g++) begin
      ccd_load[g] = '0;
      if (col_i.valid) begin
        ccd_load[g] = (col_bg == BG_W'(g)) ? timer_load(timing_i.t_ccd_l) :
            timer_load(timing_i.t_ccd_s);
      end
    end

    refpb_load = '0;
    any_load   = '0;
    mrd_load   = '0;
    mrw_load   = '0;
    exit_load  = '0;
    if (row_i.valid) begin
      unique case (row_i.cmd)
        CMD_REFPB: refpb_load = timer_load(timing_i.t_pbr2pbr);
        CMD_REFAB: any_load = timer_load(timing_i.t_rfcab);
        CMD_PDX:   any_load = timer_load(timing_i.t_xp);
        CMD_SRX:   any_load = timer_load(timing_i.t_xsr);
        CMD_PDE:   exit_load = timer_load(timing_i.t_cke);
        CMD_SRE:   exit_load = timer_load(timing_i.t_sr);
        CMD_MRW: begin
          mrd_load = timer_load(timing_i.t_mrd);
          mrw_load = timer_load(timing_i.t_mrw);
        end
        default:   ;
      endcase
    end
  end

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rrd_count_q   <= '0;
      faw_count_q   <= '0;
      faw_slot_q    <= '0;
      ccd_count_q   <= '0;
      wtr_count_q   <= '0;
      rtw_count_q   <= '0;
      refpb_count_q <= '0;
      any_count_q   <= '0;
      mrd_count_q   <= '0;
      mrw_count_q   <= '0;
      exit_count_q  <= '0;
    end else begin
      rrd_count_q   <= timer_next(rrd_count_q, rrd_load);
      wtr_count_q   <= timer_next(wtr_count_q, wtr_load);
      rtw_count_q   <= timer_next(rtw_count_q, rtw_load);
      refpb_count_q <= timer_next(refpb_count_q, refpb_load);
      any_count_q   <= timer_next(any_count_q, any_load);
      mrd_count_q   <= timer_next(mrd_count_q, mrd_load);
      mrw_count_q   <= timer_next(mrw_count_q, mrw_load);
      exit_count_q  <= timer_next(exit_count_q, exit_load);

      for (int g = 0; g < NUM_BG; g++) begin
        ccd_count_q[g] <= timer_next(ccd_count_q[g], ccd_load[g]);
      end

      // The slot about to be reused holds the oldest of the last four ACTs.
      for (int s = 0; s < FAW_SLOTS; s++) begin
        if (act && (faw_slot_q == s[$clog2(FAW_SLOTS)-1:0])) begin
          faw_count_q[s] <= timer_load(timing_i.t_faw);
        end else begin
          faw_count_q[s] <= timer_next(faw_count_q[s], '0);
        end
      end
      if (act) begin
        faw_slot_q <= faw_slot_q + 1'b1;
      end
    end
  end

  // POWER STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_q <= PWR_ACTIVE;
    end else if (row_i.valid) begin
      unique case (row_i.cmd)
        CMD_PDE: power_q <= PWR_DOWN;
        CMD_SRE: power_q <= PWR_SELF_REFRESH;
        CMD_PDX, CMD_SRX: power_q <= PWR_ACTIVE;
        default: ;
      endcase
    end
  end

  // READINESS
  always_comb begin
    ready_o          = '0;
    ready_o.act_ok   = (rrd_count_q == '0) && (faw_count_q[faw_slot_q] == '0);
    ready_o.rd_ok    = (wtr_count_q == '0);
    ready_o.wr_ok    = (rtw_count_q == '0);
    ready_o.refpb_ok = (refpb_count_q == '0);
    ready_o.any_ok   = (any_count_q == '0);
    ready_o.mrd_ok   = (mrd_count_q == '0);
    ready_o.mrw_ok   = (mrw_count_q == '0);
    ready_o.exit_ok  = (exit_count_q == '0);
    for (int g = 0; g < NUM_BG; g++) begin
      ready_o.ccd_ok[g] = (ccd_count_q[g] == '0);
    end
  end

  assign power_o = power_q;

  // ASSERTIONS
  `FY_ASSERT(a_act_timing, act |-> ready_o.act_ok, clk_i, rst_ni)
  `FY_ASSERT(a_rd_timing, rd |-> ready_o.rd_ok && ready_o.ccd_ok[col_bg], clk_i, rst_ni)
  `FY_ASSERT(a_wr_timing, wr |-> ready_o.wr_ok && ready_o.ccd_ok[col_bg], clk_i, rst_ni)
  `FY_ASSERT(a_any_timing, (row_i.valid || col_i.valid) |-> ready_o.any_ok, clk_i, rst_ni)
  `FY_ASSERT(a_power_down_only_exit,
             (power_q == PWR_DOWN) |-> !col_i.valid && (!row_i.valid || (row_i.cmd == CMD_PDX)),
             clk_i, rst_ni)
  `FY_ASSERT(
      a_self_refresh_only_exit,
      (power_q == PWR_SELF_REFRESH) |-> !col_i.valid && (!row_i.valid || (row_i.cmd == CMD_SRX)),
      clk_i, rst_ni)
  `FY_ASSERT(a_row_slot_kind, row_i.valid |-> !(row_i.cmd inside {CMD_NOP, CMD_RD, CMD_WR}), clk_i,
             rst_ni)

endmodule
