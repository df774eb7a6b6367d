class fy_dev_cfg;

  // TIMING PER SET POINT
  timing_t timing[NUM_SP];  // cycles of that set point
  real period_ns[NUM_SP] = '{3.125, 6.25, 12.5};
  real refresh_limit_trefipb = 33.0;
  real postpone_limit = 8.0;  // refreshes the credit may owe
  real postpone_slack = 1.0;  // tREFIpb, the interval the credit has not yet counted
  real switch_refresh_slack = 1.0;  // tREFIpb, a partial interval counted as one at SRE

  // DEVICE
  int unsigned fsp_mr_addr = 'h10;  // MRW address that names the prepared set point

  // Rules a real device needs that are not listed in the specification:
  // tRAS, tRTP and tWR before a PREAB for each open bank, tRP from any PRE and
  // tRFCpb from any REFpb to a REFab, and all banks closed at SRE.
  bit extra_rules = 1'b1;

  // PHY
  int unsigned rd_latency = 8;  // RD cycle to the cycle rd_valid is seen
  int unsigned err_rate_ppm = 0;  // random read errors

  function new();
    for (int sp = 0; sp < NUM_SP; sp++) begin
      timing[sp] = default_timing(sp);
    end
  endfunction

  // Reset values of the timing tables.
  static function timing_t default_timing(int sp);
    timing_t t;
    case (sp)
      0: begin
        t.t_rcd = 6;
        t.t_rp = 6;
        t.t_ras = 14;
        t.t_rtp = 3;
        t.t_wr = 14;
        t.t_rrd = 2;
        t.t_faw = 7;
        t.t_ccd_s = 1;
        t.t_ccd_l = 2;
        t.t_wtr = 8;
        t.t_rtw = 4;
        t.t_rfcpb = 29;
        t.t_rfcab = 68;
        t.t_pbr2pbr = 29;
        t.t_mrw = 4;
        t.t_mrd = 5;
        t.t_xp = 3;
        t.t_cke = 3;
        t.t_xsr = 70;
        t.t_sr = 5;
        t.t_refipb = 78;
      end
      1: begin
        t.t_rcd = 3;
        t.t_rp = 3;
        t.t_ras = 7;
        t.t_rtp = 2;
        t.t_wr = 7;
        t.t_rrd = 1;
        t.t_faw = 4;
        t.t_ccd_s = 1;
        t.t_ccd_l = 1;
        t.t_wtr = 4;
        t.t_rtw = 3;
        t.t_rfcpb = 15;
        t.t_rfcab = 34;
        t.t_pbr2pbr = 15;
        t.t_mrw = 2;
        t.t_mrd = 3;
        t.t_xp = 2;
        t.t_cke = 2;
        t.t_xsr = 35;
        t.t_sr = 3;
        t.t_refipb = 39;
      end
      default: begin
        t.t_rcd = 2;
        t.t_rp = 2;
        t.t_ras = 4;
        t.t_rtp = 1;
        t.t_wr = 4;
        t.t_rrd = 1;
        t.t_faw = 2;
        t.t_ccd_s = 1;
        t.t_ccd_l = 1;
        t.t_wtr = 2;
        t.t_rtw = 2;
        t.t_rfcpb = 8;
        t.t_rfcab = 17;
        t.t_pbr2pbr = 8;
        t.t_mrw = 1;
        t.t_mrd = 2;
        t.t_xp = 1;
        t.t_cke = 1;
        t.t_xsr = 18;
        t.t_sr = 2;
        t.t_refipb = 19;
      end
    endcase
    return t;
  endfunction

  // Refresh interval limit at a set point, in ps.
  function real refresh_limit_ps(int sp);
    int unsigned refi = (timing[sp].t_refipb == 0) ? 1 : int'(timing[sp].t_refipb);
    return refresh_limit_trefipb * real'(refi) * period_ns[sp] * 1000.0;
  endfunction

endclass
