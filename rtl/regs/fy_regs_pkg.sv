// Register map constants and reset values of the register file.
package fy_regs_pkg;
  import fy_pkg::*;

  // WORD OFFSETS
  localparam int unsigned REG_W = 32;
  localparam int unsigned WORD_ADDR_W = 10;
  localparam int unsigned TIMING_REGS = 21;
  localparam int unsigned TIMING_XSR = 18;  // register index of tXSR
  localparam int unsigned TIMING_REFIPB = 20;

  typedef enum logic [WORD_ADDR_W-1:0] {
    W_CTRL        = 10'h000,
    W_STATUS      = 10'h001,
    W_CMD         = 10'h002,
    W_INT_STATUS  = 10'h003,
    W_INT_ENABLE  = 10'h004,
    W_WATERMARK   = 10'h005,
    W_URGENCY     = 10'h006,
    W_PAGE        = 10'h007,
    W_REFCFG      = 10'h008,
    W_ERR_WINDOW  = 10'h009,
    W_ERR_THRESH  = 10'h00A,
    W_PD_IDLE     = 10'h00B,
    W_SR_IDLE     = 10'h00C,
    W_RT_PREFETCH = 10'h00D,
    W_ERR_COUNT   = 10'h00E,
    W_RT_LIMIT    = 10'h00F,
    W_COUNTER     = 10'h010,
    W_ERR_TOTAL0  = 10'h011,
    W_ERR_TOTAL1  = 10'h012
  } ctrl_reg_e;

  // Per-port block at 0x100 + 0x80 * p, words within the block
  localparam int unsigned PORT_BLOCK_BASE = 2;  // paddr[11:7] of port 0
  localparam int unsigned TIMING_BLOCK_BASE = 8;  // paddr[11:7] of SP0
  localparam int unsigned MRW_BLOCK_BASE = 24;  // paddr[11:6] of SP0
  localparam int unsigned PORT_QOS_RATE = 0;
  localparam int unsigned PORT_QOS_BURST = 1;
  localparam int unsigned PORT_QOS_WEIGHT = 2;
  localparam int unsigned PORT_STARVE_BOUND = 3;
  localparam int unsigned PORT_DEADLINE = 4;
  localparam int unsigned PORT_RD_BYTES_LO = 8;
  localparam int unsigned PORT_RD_BYTES_HI = 9;
  localparam int unsigned PORT_WR_BYTES_LO = 10;
  localparam int unsigned PORT_WR_BYTES_HI = 11;
  localparam int unsigned PORT_LAT_SUM = 12;
  localparam int unsigned PORT_LAT_MAX = 13;
  localparam int unsigned PORT_LAT_COUNT = 14;
  localparam int unsigned PORT_REGION_FIRST = 16;

  // INTERRUPT BITS
  localparam int unsigned INT_BITS = 5;
  localparam int unsigned INT_CMD_REFUSED = 3;

  // CTRL RESET
  localparam ctrl_cfg_t CTRL_CFG_RESET = '{
      init_en: 1'b0,
      admit_en: 1'b0,
      hash_en: 1'b0,
      drain_mode: 1'b0,
      auto_step_down: 1'b0,
      refresh_en: 1'b1,
      wr_high: QUEUE_IDX_W'(32),
      wr_low: QUEUE_IDX_W'(8),
      drain_min: QUEUE_IDX_W'(24),
      drain_cycles: 8'd64,
      urgent_thresh: DEADLINE_W'(4),
      queue_wait_bound: 16'd1024,
      idle_close: 8'd0,
      rt_reserve: '0,
      err_window: 24'd65536,
      err_thresh: 16'd16,
      pd_idle: 16'd0,
      sr_idle: 24'd0,
      rt_watermark: 8'd0,
      rt_timeout: 16'd4096,
      ref_settle: 5'd0,
      boot_sp: SP0
  };

  // P3RT keeps at least rt_reserve_min queue entries for its real-time port, so
  // its reset PAGE.RT_RESERVE is that floor. At the floor of 16 its reset
  // watermarks leave the general ports a quarter of their 32 entries for reads.
  function automatic ctrl_cfg_t ctrl_cfg_reset(int unsigned rt_reserve_min);
    ctrl_cfg_t cfg;

    cfg = CTRL_CFG_RESET;
    if (rt_reserve_min != 0) begin
      cfg.rt_reserve = QUEUE_IDX_W'(rt_reserve_min);
      cfg.wr_high    = QUEUE_IDX_W'(24);
      cfg.drain_min  = QUEUE_IDX_W'(16);
    end
    return cfg;
  endfunction

  // PORT RESET
  // Region 0 opens the whole space for reads and writes.
  localparam region_t REGION_OPEN = '{
      enable: 1'b1,
      read_ok: 1'b1,
      write_ok: 1'b1,
      base: '0,
      limit: '1
  };

  localparam port_cfg_t PORT_CFG_RESET = '{
      region: {{(NUM_REGIONS - 1) {region_t'('0)}}, REGION_OPEN},
      deadline: '0,
      rate: 16'h0100,
      burst: 16'd64,
      weight: 8'd1,
      starve_bound: 16'd256,
      hit_cap: 6'd16
  };

  localparam port_acfg_t PORT_ACFG_RESET = '{rt_limit: RT_LIMIT_W'(160)};

  // TIMING TABLE RESET
  localparam timing_t [NUM_SP-1:0] TIMING_RESET = '{
      '{
          t_rcd: 8'd2,
          t_rp: 8'd2,
          t_ras: 8'd4,
          t_rtp: 8'd1,
          t_wr: 8'd4,
          t_rrd: 8'd1,
          t_faw: 8'd2,
          t_ccd_s: 8'd1,
          t_ccd_l: 8'd1,
          t_wtr: 8'd2,
          t_rtw: 8'd2,
          t_rfcpb: 8'd8,
          t_rfcab: 8'd17,
          t_pbr2pbr: 8'd8,
          t_mrw: 8'd1,
          t_mrd: 8'd2,
          t_xp: 8'd1,
          t_cke: 8'd1,
          t_xsr: 8'd18,
          t_sr: 8'd2,
          t_refipb: 12'd19
      },
      '{
          t_rcd: 8'd3,
          t_rp: 8'd3,
          t_ras: 8'd7,
          t_rtp: 8'd2,
          t_wr: 8'd7,
          t_rrd: 8'd1,
          t_faw: 8'd4,
          t_ccd_s: 8'd1,
          t_ccd_l: 8'd1,
          t_wtr: 8'd4,
          t_rtw: 8'd3,
          t_rfcpb: 8'd15,
          t_rfcab: 8'd34,
          t_pbr2pbr: 8'd15,
          t_mrw: 8'd2,
          t_mrd: 8'd3,
          t_xp: 8'd2,
          t_cke: 8'd2,
          t_xsr: 8'd35,
          t_sr: 8'd3,
          t_refipb: 12'd39
      },
      '{
          t_rcd: 8'd6,
          t_rp: 8'd6,
          t_ras: 8'd14,
          t_rtp: 8'd3,
          t_wr: 8'd14,
          t_rrd: 8'd2,
          t_faw: 8'd7,
          t_ccd_s: 8'd1,
          t_ccd_l: 8'd2,
          t_wtr: 8'd8,
          t_rtw: 8'd4,
          t_rfcpb: 8'd29,
          t_rfcab: 8'd68,
          t_pbr2pbr: 8'd29,
          t_mrw: 8'd4,
          t_mrd: 8'd5,
          t_xp: 8'd3,
          t_cke: 8'd3,
          t_xsr: 8'd70,
          t_sr: 8'd5,
          t_refipb: 12'd78
      }
  };

  // TIMING REGISTER ACCESS
  // Register n of a table holds field n of timing_t, in declaration order.
  function automatic logic [REFI_W-1:0] timing_read(input timing_t table_value,
                                                    input logic [4:0] index);
    logic [REFI_W-1:0] value;
    case (index)
      5'd0:    value = REFI_W'(table_value.t_rcd);
      5'd1:    value = REFI_W'(table_value.t_rp);
      5'd2:    value = REFI_W'(table_value.t_ras);
      5'd3:    value = REFI_W'(table_value.t_rtp);
      5'd4:    value = REFI_W'(table_value.t_wr);
      5'd5:    value = REFI_W'(table_value.t_rrd);
      5'd6:    value = REFI_W'(table_value.t_faw);
      5'd7:    value = REFI_W'(table_value.t_ccd_s);
      5'd8:    value = REFI_W'(table_value.t_ccd_l);
      5'd9:    value = REFI_W'(table_value.t_wtr);
      5'd10:   value = REFI_W'(table_value.t_rtw);
      5'd11:   value = REFI_W'(table_value.t_rfcpb);
      5'd12:   value = REFI_W'(table_value.t_rfcab);
      5'd13:   value = REFI_W'(table_value.t_pbr2pbr);
      5'd14:   value = REFI_W'(table_value.t_mrw);
      5'd15:   value = REFI_W'(table_value.t_mrd);
      5'd16:   value = REFI_W'(table_value.t_xp);
      5'd17:   value = REFI_W'(table_value.t_cke);
      5'd18:   value = REFI_W'(table_value.t_xsr);
      5'd19:   value = REFI_W'(table_value.t_sr);
      5'd20:   value = table_value.t_refipb;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic timing_t timing_write(input timing_t table_value, input logic [4:0] index,
                                           input logic [REFI_W-1:0] value);
    timing_t updated;
    updated = table_value;
    case (index)
      5'd0:    updated.t_rcd = value[TIMER_W-1:0];
      5'd1:    updated.t_rp = value[TIMER_W-1:0];
      5'd2:    updated.t_ras = value[TIMER_W-1:0];
      5'd3:    updated.t_rtp = value[TIMER_W-1:0];
      5'd4:    updated.t_wr = value[TIMER_W-1:0];
      5'd5:    updated.t_rrd = value[TIMER_W-1:0];
      5'd6:    updated.t_faw = value[TIMER_W-1:0];
      5'd7:    updated.t_ccd_s = value[TIMER_W-1:0];
      5'd8:    updated.t_ccd_l = value[TIMER_W-1:0];
      5'd9:    updated.t_wtr = value[TIMER_W-1:0];
      5'd10:   updated.t_rtw = value[TIMER_W-1:0];
      5'd11:   updated.t_rfcpb = value[TIMER_W-1:0];
      5'd12:   updated.t_rfcab = value[TIMER_W-1:0];
      5'd13:   updated.t_pbr2pbr = value[TIMER_W-1:0];
      5'd14:   updated.t_mrw = value[TIMER_W-1:0];
      5'd15:   updated.t_mrd = value[TIMER_W-1:0];
      5'd16:   updated.t_xp = value[TIMER_W-1:0];
      5'd17:   updated.t_cke = value[TIMER_W-1:0];
      5'd18:   updated.t_xsr = value[TIMER_W-1:0];
      5'd19:   updated.t_sr = value[TIMER_W-1:0];
      5'd20:   updated.t_refipb = value;
      default: updated = table_value;
    endcase
    return updated;
  endfunction

endpackage
