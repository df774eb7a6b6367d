// APB4 slave and register storage of the controller, in pclk.
module fy_regs_file
  import fy_pkg::*;
  import fy_regs_pkg::*;
#(
    parameter int unsigned NUM_PORTS = MAX_PORTS,
    parameter int unsigned APB_ADDR_W = 12,
    parameter int unsigned RT_RESERVE_MIN = 0  // least PAGE.RT_RESERVE, 0 without a real-time port
) (
    input  logic                          pclk_i,
    input  logic                          rst_ni,
    // APB
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic         [APB_ADDR_W-1:0] paddr_i,
    input  logic         [     REG_W-1:0] pwdata_i,
    input  logic         [   REG_W/8-1:0] pstrb_i,
    output logic         [     REG_W-1:0] prdata_o,
    output logic                          pready_o,
    output logic                          pslverr_o,
    output logic                          irq_o,
    // REGISTER CONTENTS
    output ctrl_cfg_t                     cfg_o,
    output port_cfg_t    [ NUM_PORTS-1:0] port_cfg_o,
    output timing_t      [    NUM_SP-1:0] timing_o,
    output mrw_table_t   [    NUM_SP-1:0] mrw_o,
    output logic                          ctrl_write_o,
    output logic         [ NUM_PORTS-1:0] port_write_o,
    output port_acfg_t                    acfg_o,
    output logic                          acfg_write_o,
    // COUNTER SNAPSHOT
    output logic                          snapshot_o,
    output logic                          snapshot_clear_o,
    input  logic                          snapshot_busy_i,
    input  port_stats_t  [ NUM_PORTS-1:0] counters_i,
    // COMMAND
    output logic                          cmd_write_o,
    output sw_cmd_t                       cmd_o,
    input  logic                          cmd_pending_i,
    // CONTROLLER VIEW
    input  logic         [    NUM_SP-1:0] table_protect_i,
    input  ctrl_status_t                  status_i,
    input  ctrl_event_t                   event_i
);

  `include "fy_assert.svh"

  if (APB_ADDR_W != 12) begin : g_addr_check
    $error("fy_regs_file: the register map needs a 12-bit APB address");
  end

  // A floor above 48 less the reset WR_HIGH would put the reset state outside
  // the watermark rule, so the core must not pass one from a larger DEPTH.
  localparam ctrl_cfg_t CfgReset = ctrl_cfg_reset(RT_RESERVE_MIN);

  if (RT_RESERVE_MIN + int'(CfgReset.wr_high) > QUEUE_DEPTH) begin : g_reserve_check
    $error("fy_regs_file: RT_RESERVE_MIN leaves no room for the reset WR_HIGH");
  end

  // STORAGE
  ctrl_cfg_t                    cfg_q;
  ctrl_cfg_t                    cfg_d;
  port_cfg_t  [  NUM_PORTS-1:0] port_q;
  port_cfg_t  [  NUM_PORTS-1:0] port_d;
  timing_t    [     NUM_SP-1:0] timing_q;
  timing_t    [     NUM_SP-1:0] timing_d;
  mrw_table_t [     NUM_SP-1:0] mrw_q;
  mrw_table_t [     NUM_SP-1:0] mrw_d;
  logic       [   INT_BITS-1:0] int_status_q;
  logic       [   INT_BITS-1:0] int_status_d;
  logic       [   INT_BITS-1:0] int_enable_q;
  logic       [   INT_BITS-1:0] int_enable_d;
  logic                         irq_q;
  port_acfg_t                   acfg_q;
  port_acfg_t                   acfg_d;
  logic                         counter_clear_q;
  logic                         counter_clear_d;

  // DECODE
  logic                         access;
  logic                         write;
  logic       [WORD_ADDR_W-1:0] word;
  logic       [            4:0] block;  // paddr[11:7]
  logic       [            5:0] half_block;  // paddr[11:6]
  logic       [            4:0] block_word;  // paddr[6:2]
  logic                         hit_ctrl;
  logic                         hit_port;
  logic                         counter_word;
  logic                         hit_timing;
  logic                         hit_mrw;
  logic       [     PORT_W-1:0] port_index;
  logic                         port_present;
  logic       [       SP_W-1:0] timing_sp;
  logic       [       SP_W-1:0] mrw_sp;
  logic       [  MRW_IDX_W-1:0] mrw_index;
  logic                         mapped;
  logic                         table_refused;
  logic                         cmd_refused;
  logic                         range_refused;
  logic       [      REG_W-1:0] read_word;
  logic       [      REG_W-1:0] byte_mask;
  logic       [      REG_W-1:0] merged;

  // Byte lanes come from the strobes, so the low address bits are not decoded.
  logic                         unused_byte_addr;
  assign unused_byte_addr = ^paddr_i[1:0];

  assign access = psel_i && penable_i;
  assign write = access && pwrite_i;
  assign word = paddr_i[11:2];
  assign block = paddr_i[11:7];
  assign half_block = paddr_i[11:6];
  assign block_word = paddr_i[6:2];

  assign hit_ctrl = (word <= WORD_ADDR_W'(W_ERR_TOTAL1));
  assign counter_word = (block_word >= 5'(PORT_RD_BYTES_LO)) && (block_word <= 5'(PORT_LAT_COUNT));
  assign hit_port = (block >= 5'(PORT_BLOCK_BASE)) && (block < 5'(PORT_BLOCK_BASE + MAX_PORTS))
      && ((block_word <= 5'(PORT_DEADLINE)) || counter_word
      || (block_word >= 5'(PORT_REGION_FIRST)));
  assign hit_timing = (block >= 5'(TIMING_BLOCK_BASE)) && (block < 5'(TIMING_BLOCK_BASE + NUM_SP))
      && (block_word < 5'(TIMING_REGS));
  assign hit_mrw = (half_block >= 6'(MRW_BLOCK_BASE)) && (half_block < 6'(MRW_BLOCK_BASE + NUM_SP))
      && !paddr_i[5];

  assign port_index = PORT_W'(block - 5'(PORT_BLOCK_BASE));
  assign port_present = (32'(port_index) < NUM_PORTS);
  assign timing_sp = SP_W'(block - 5'(TIMING_BLOCK_BASE));
  assign mrw_sp = SP_W'(half_block - 6'(MRW_BLOCK_BASE));
  assign mrw_index = paddr_i[4:2];
  assign mapped = hit_ctrl || hit_port || hit_timing || hit_mrw;

  assign table_refused = (hit_timing && table_protect_i[timing_sp])
      || (hit_mrw && table_protect_i[mrw_sp]);
  // Only a write that carries a command is refused while one is pending.
  assign cmd_refused = hit_ctrl && (word == WORD_ADDR_W'(W_CMD)) && pstrb_i[0]
      && (sw_op_e'(pwdata_i[1:0]) != SW_NONE) && cmd_pending_i;

  // RANGE CHECKS
  // A settle level of +7 or below -8 is refused, and so is a tXSR that spans
  // more refresh intervals than a switch can settle for. The margin is the
  // settle rule's allowance per phase, and a tXSR of 0 counts as 1 there.
  localparam int unsigned XsrMargin = 3;
  localparam int unsigned XsrIntervals = 7;
  localparam int unsigned SpanW = REFI_W + 3;

  // Only the fields of the interval rules are read.
  /* verilator lint_off UNUSEDSIGNAL */
  timing_t             table_new;  // addressed table as the write leaves it
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [SpanW-1:0] xsr_span;
  logic    [SpanW-1:0] refi_span;
  logic                settle_refused;
  logic                xsr_refused;

  function automatic logic [TIMER_W-1:0] wait_of(input logic [TIMER_W-1:0] value);
    return (value == '0) ? TIMER_W'(1) : value;
  endfunction

  always_comb begin
    table_new = '0;
    for (int unsigned s = 0; s < NUM_SP; s++) begin
      if (timing_sp == SP_W'(s)) begin
        table_new = timing_q[s];
      end
    end
    table_new = timing_write(table_new, block_word, merged[REFI_W-1:0]);
  end

  assign xsr_span = SpanW'(wait_of(table_new.t_xsr)) + SpanW'(XsrMargin);
  assign refi_span = SpanW'(table_new.t_refipb) * SpanW'(XsrIntervals);
  assign settle_refused = hit_ctrl && (word == WORD_ADDR_W'(W_REFCFG))
      && (merged[4:0] >= 5'd7) && (merged[4:0] <= 5'd23);
  assign xsr_refused = hit_timing && ((block_word == 5'(TIMING_XSR))
      || (block_word == 5'(TIMING_REFIPB))) && (xsr_span > refi_span);

  // SELF-REFRESH ENTRY RULE
  // W + tRP + 3 of the table after the write must fit in seven intervals, as
  // tXSR + 3 must, so that no self-refresh entry spans more than 14. Each of
  // the waits that make up W is compared on its own, which keeps a max tree
  // off the PSLVERR path.
  localparam int unsigned FirstWaits = 7;

  logic [FirstWaits-1:0][TIMER_W-1:0] first_waits;
  logic [FirstWaits-1:0]              first_over;
  logic [     SpanW-1:0]              precharge_span;
  logic                               entry_refused;

  assign first_waits = {
    table_new.t_rfcab,
    table_new.t_rfcpb,
    table_new.t_pbr2pbr,
    table_new.t_ras,
    table_new.t_rtp,
    table_new.t_wr,
    table_new.t_xp
  };
  assign precharge_span = SpanW'(wait_of(table_new.t_rp)) + SpanW'(XsrMargin);

  always_comb begin
    for (int unsigned i = 0; i < FirstWaits; i++) begin
      first_over[i] = (SpanW'(wait_of(first_waits[i])) + precharge_span) > refi_span;
    end
  end

  assign entry_refused = hit_timing && (|first_over);

  // WATERMARK RULES
  // Checked on the values the write leaves, so a PAGE write whose RT_RESERVE
  // no longer leaves room for WR_HIGH is refused too, and so is one whose
  // RT_RESERVE is below the floor of the real-time port.
  localparam int unsigned LevelW = QUEUE_IDX_W + 1;
  localparam logic [QUEUE_IDX_W-1:0] ReserveMin = QUEUE_IDX_W'(RT_RESERVE_MIN);

  logic [QUEUE_IDX_W-1:0] wr_high_new;
  logic [QUEUE_IDX_W-1:0] wr_low_new;
  logic [QUEUE_IDX_W-1:0] drain_min_new;
  logic [            7:0] drain_cycles_new;
  logic [QUEUE_IDX_W-1:0] rt_reserve_new;
  logic                   watermark_word;
  logic                   watermark_refused;
  logic                   reserve_low;
  logic                   reserve_low_q;  // of the stored value, for the assertion below

  if (RT_RESERVE_MIN != 0) begin : g_reserve_floor
    assign reserve_low   = rt_reserve_new < ReserveMin;
    assign reserve_low_q = cfg_q.rt_reserve < ReserveMin;
  end else begin : g_no_reserve_floor
    assign reserve_low   = 1'b0;
    assign reserve_low_q = 1'b0;
  end

  always_comb begin
    wr_high_new      = cfg_q.wr_high;
    wr_low_new       = cfg_q.wr_low;
    drain_min_new    = cfg_q.drain_min;
    drain_cycles_new = cfg_q.drain_cycles;
    rt_reserve_new   = cfg_q.rt_reserve;
    if (word == WORD_ADDR_W'(W_WATERMARK)) begin
      wr_high_new      = merged[5:0];
      wr_low_new       = merged[13:8];
      drain_min_new    = merged[21:16];
      drain_cycles_new = merged[31:24];
    end
    if (word == WORD_ADDR_W'(W_PAGE)) begin
      rt_reserve_new = merged[13:8];
    end
  end

  assign watermark_word = hit_ctrl && ((word == WORD_ADDR_W'(W_WATERMARK))
      || (word == WORD_ADDR_W'(W_PAGE)));
  assign watermark_refused = watermark_word && ((wr_low_new >= wr_high_new)
      || ((LevelW'(wr_high_new) + LevelW'(rt_reserve_new)) > LevelW'(QUEUE_DEPTH))
      || reserve_low
      || (drain_min_new == '0)
      || ((LevelW'(drain_min_new) + LevelW'(wr_low_new)) > LevelW'(wr_high_new))
      || (drain_cycles_new == '0));

  // BOOT SET POINT
  // Only SP0 to SP2 have a table, so BOOT_SP 3 is refused like a switch to it.
  logic boot_sp_refused;

  assign boot_sp_refused = hit_ctrl && (word == WORD_ADDR_W'(W_CTRL))
      && (merged[9:8] >= SP_W'(NUM_SP));

  assign range_refused = settle_refused || xsr_refused || entry_refused || watermark_refused
      || boot_sp_refused;

  always_comb begin
    for (int unsigned b = 0; b < REG_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  assign merged = (read_word & ~byte_mask) | (pwdata_i & byte_mask);

  // READ MUX
  always_comb begin
    read_word = '0;
    if (hit_ctrl) begin
      unique case (word)
        W_CTRL: begin
          read_word[0]   = cfg_q.admit_en;
          read_word[1]   = cfg_q.hash_en;
          read_word[2]   = cfg_q.drain_mode;
          read_word[3]   = cfg_q.auto_step_down;
          read_word[4]   = cfg_q.refresh_en;
          read_word[5]   = cfg_q.init_en;
          read_word[9:8] = cfg_q.boot_sp;
        end
        W_STATUS: begin
          read_word[1:0] = status_i.cur_sp;
          read_word[2]   = status_i.init_done;
          read_word[3]   = status_i.switch_busy;
          read_word[4]   = status_i.self_refresh;
          read_word[6:5] = status_i.power_down;
          read_word[7]   = status_i.wm_timeout;
          read_word[8]   = status_i.err_at_floor;
          read_word[9]   = cmd_pending_i;
          read_word[10]  = status_i.switch_refused;
        end
        W_CMD: read_word = '0;
        W_INT_STATUS: read_word[INT_BITS-1:0] = int_status_q;
        W_INT_ENABLE: read_word[INT_BITS-1:0] = int_enable_q;
        W_WATERMARK: begin
          read_word[5:0]   = cfg_q.wr_high;
          read_word[13:8]  = cfg_q.wr_low;
          read_word[21:16] = cfg_q.drain_min;
          read_word[31:24] = cfg_q.drain_cycles;
        end
        W_URGENCY: begin
          read_word[7:0]   = cfg_q.urgent_thresh;
          read_word[31:16] = cfg_q.queue_wait_bound;
        end
        W_PAGE: begin
          read_word[7:0]  = cfg_q.idle_close;
          read_word[13:8] = cfg_q.rt_reserve;
        end
        W_REFCFG: read_word[4:0] = cfg_q.ref_settle;
        W_ERR_WINDOW: read_word[23:0] = cfg_q.err_window;
        W_ERR_THRESH: read_word[15:0] = cfg_q.err_thresh;
        W_PD_IDLE: read_word[15:0] = cfg_q.pd_idle;
        W_SR_IDLE: read_word[23:0] = cfg_q.sr_idle;
        W_RT_PREFETCH: begin
          read_word[7:0]   = cfg_q.rt_watermark;
          read_word[31:16] = cfg_q.rt_timeout;
        end
        W_ERR_COUNT: begin
          read_word[15:0]  = status_i.err_count_ch0;
          read_word[31:16] = status_i.err_count_ch1;
        end
        W_RT_LIMIT: read_word[RT_LIMIT_W-1:0] = acfg_q.rt_limit;
        W_COUNTER: begin
          read_word[1]  = counter_clear_q;
          read_word[31] = snapshot_busy_i;
        end
        W_ERR_TOTAL0: read_word = status_i.err_total_ch0;
        W_ERR_TOTAL1: read_word = status_i.err_total_ch1;
        default: read_word = '0;
      endcase
    end else if (hit_port && port_present) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (port_index == PORT_W'(p)) begin
          if (block_word >= 5'(PORT_REGION_FIRST)) begin
            for (int unsigned n = 0; n < NUM_REGIONS; n++) begin
              if (block_word[3:1] == 3'(n)) begin
                if (block_word[0]) begin
                  read_word[REGION_PAGE_W-1:0] = port_q[p].region[n].limit;
                end else begin
                  read_word[REGION_PAGE_W-1:0] = port_q[p].region[n].base;
                  read_word[28] = port_q[p].region[n].enable;
                  read_word[29] = port_q[p].region[n].read_ok;
                  read_word[30] = port_q[p].region[n].write_ok;
                end
              end
            end
          end else begin
            case (block_word)
              5'(PORT_QOS_RATE): read_word[15:0] = port_q[p].rate;
              5'(PORT_QOS_BURST): read_word[15:0] = port_q[p].burst;
              5'(PORT_QOS_WEIGHT): begin
                read_word[7:0]  = port_q[p].weight;
                read_word[13:8] = port_q[p].hit_cap;
              end
              5'(PORT_STARVE_BOUND): read_word[15:0] = port_q[p].starve_bound;
              5'(PORT_DEADLINE): read_word[7:0] = port_q[p].deadline;
              5'(PORT_RD_BYTES_LO): read_word = counters_i[p].rd_bytes[31:0];
              5'(PORT_RD_BYTES_HI): read_word = counters_i[p].rd_bytes[63:32];
              5'(PORT_WR_BYTES_LO): read_word = counters_i[p].wr_bytes[31:0];
              5'(PORT_WR_BYTES_HI): read_word = counters_i[p].wr_bytes[63:32];
              5'(PORT_LAT_SUM): read_word = counters_i[p].lat_sum;
              5'(PORT_LAT_MAX): read_word[15:0] = counters_i[p].lat_max;
              5'(PORT_LAT_COUNT): read_word = counters_i[p].lat_count;
              default: read_word = '0;
            endcase
          end
        end
      end
    end else if (hit_timing) begin
      for (int unsigned s = 0; s < NUM_SP; s++) begin
        if (timing_sp == SP_W'(s)) begin
          read_word[REFI_W-1:0] = timing_read(timing_q[s], block_word);
        end
      end
    end else if (hit_mrw) begin
      for (int unsigned s = 0; s < NUM_SP; s++) begin
        if (mrw_sp == SP_W'(s)) begin
          read_word[7:0]   = mrw_q[s][mrw_index].addr;
          read_word[15:8]  = mrw_q[s][mrw_index].data;
          read_word[23:16] = mrw_q[s][mrw_index].delay;
          read_word[30]    = mrw_q[s][mrw_index].after;
          read_word[31]    = mrw_q[s][mrw_index].valid;
        end
      end
    end
  end

  // WRITES
  logic write_ok;

  assign write_ok = write && mapped && !table_refused && !cmd_refused && !range_refused;

  always_comb begin
    cfg_d           = cfg_q;
    port_d          = port_q;
    timing_d        = timing_q;
    mrw_d           = mrw_q;
    int_enable_d    = int_enable_q;
    int_status_d    = int_status_q;
    acfg_d          = acfg_q;
    counter_clear_d = counter_clear_q;
    ctrl_write_o    = 1'b0;
    port_write_o    = '0;
    acfg_write_o    = 1'b0;
    snapshot_o      = 1'b0;
    cmd_write_o     = 1'b0;
    cmd_o           = '{op: sw_op_e'(merged[1:0]), sp: merged[5:4]};

    if (write_ok && hit_ctrl) begin
      unique case (word)
        W_CTRL: begin
          cfg_d.admit_en       = merged[0];
          cfg_d.hash_en        = merged[1];
          cfg_d.drain_mode     = merged[2];
          cfg_d.auto_step_down = merged[3];
          cfg_d.refresh_en     = merged[4];
          cfg_d.init_en        = merged[5];
          cfg_d.boot_sp        = merged[9:8];
        end
        // A command word with OP zero carries no command, so it is dropped here.
        W_CMD:        cmd_write_o = pstrb_i[0] && (merged[1:0] != SW_NONE);
        W_INT_ENABLE: int_enable_d = merged[INT_BITS-1:0];
        W_WATERMARK: begin
          cfg_d.wr_high      = merged[5:0];
          cfg_d.wr_low       = merged[13:8];
          cfg_d.drain_min    = merged[21:16];
          cfg_d.drain_cycles = merged[31:24];
        end
        W_URGENCY: begin
          cfg_d.urgent_thresh    = merged[7:0];
          cfg_d.queue_wait_bound = merged[31:16];
        end
        W_PAGE: begin
          cfg_d.idle_close = merged[7:0];
          cfg_d.rt_reserve = merged[13:8];
        end
        W_REFCFG:     cfg_d.ref_settle = merged[4:0];
        W_ERR_WINDOW: cfg_d.err_window = merged[23:0];
        W_ERR_THRESH: cfg_d.err_thresh = merged[15:0];
        W_PD_IDLE:    cfg_d.pd_idle = merged[15:0];
        W_SR_IDLE:    cfg_d.sr_idle = merged[23:0];
        W_RT_PREFETCH: begin
          cfg_d.rt_watermark = merged[7:0];
          cfg_d.rt_timeout   = merged[31:16];
        end
        W_RT_LIMIT: begin
          acfg_d.rt_limit = merged[RT_LIMIT_W-1:0];
          acfg_write_o    = 1'b1;
        end
        // A snapshot asked for while one is still running is dropped.
        W_COUNTER: begin
          counter_clear_d = merged[1];
          snapshot_o      = merged[0] && !snapshot_busy_i;
        end
        default:      ;
      endcase
      ctrl_write_o = (word != WORD_ADDR_W'(W_STATUS)) && (word != WORD_ADDR_W'(W_CMD))
          && (word != WORD_ADDR_W'(W_INT_STATUS)) && (word != WORD_ADDR_W'(W_INT_ENABLE))
          && (word != WORD_ADDR_W'(W_ERR_COUNT)) && (word < WORD_ADDR_W'(W_RT_LIMIT));
    end

    if (write_ok && hit_port && port_present) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (port_index == PORT_W'(p)) begin
          port_write_o[p] = !counter_word;
          if (block_word >= 5'(PORT_REGION_FIRST)) begin
            for (int unsigned n = 0; n < NUM_REGIONS; n++) begin
              if (block_word[3:1] == 3'(n)) begin
                if (block_word[0]) begin
                  port_d[p].region[n].limit = merged[REGION_PAGE_W-1:0];
                end else begin
                  port_d[p].region[n].base     = merged[REGION_PAGE_W-1:0];
                  port_d[p].region[n].enable   = merged[28];
                  port_d[p].region[n].read_ok  = merged[29];
                  port_d[p].region[n].write_ok = merged[30];
                end
              end
            end
          end else begin
            case (block_word)
              5'(PORT_QOS_RATE): port_d[p].rate = merged[15:0];
              5'(PORT_QOS_BURST): port_d[p].burst = merged[15:0];
              5'(PORT_QOS_WEIGHT): begin
                port_d[p].weight  = merged[7:0];
                port_d[p].hit_cap = merged[13:8];
              end
              5'(PORT_STARVE_BOUND): port_d[p].starve_bound = merged[15:0];
              5'(PORT_DEADLINE): port_d[p].deadline = merged[7:0];
              default: ;
            endcase
          end
        end
      end
    end

    if (write_ok && hit_timing) begin
      for (int unsigned s = 0; s < NUM_SP; s++) begin
        if (timing_sp == SP_W'(s)) begin
          timing_d[s] = timing_write(timing_q[s], block_word, merged[REFI_W-1:0]);
        end
      end
    end

    if (write_ok && hit_mrw) begin
      for (int unsigned s = 0; s < NUM_SP; s++) begin
        if (mrw_sp == SP_W'(s)) begin
          mrw_d[s][mrw_index] = '{
              valid: merged[31],
              after: merged[30],
              addr: merged[7:0],
              data: merged[15:8],
              delay: merged[23:16]
          };
        end
      end
    end

    // Interrupt status: a new event wins over a clear of the same bit.
    if (write_ok && hit_ctrl && (word == WORD_ADDR_W'(W_INT_STATUS))) begin
      int_status_d = int_status_q & ~(pwdata_i[INT_BITS-1:0] & byte_mask[INT_BITS-1:0]);
    end
    // A CMD write refused on the bus counts as a refused command too.
    int_status_d = int_status_d | {event_i.switch_refused,
                                   event_i.sw_cmd_refused || (write && cmd_refused),
                                   event_i.init_done, event_i.step_down, event_i.switch_done};
  end

  always_ff @(posedge pclk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q           <= CfgReset;
      port_q          <= {NUM_PORTS{PORT_CFG_RESET}};
      timing_q        <= TIMING_RESET;
      mrw_q           <= '0;
      int_status_q    <= '0;
      int_enable_q    <= '0;
      irq_q           <= 1'b0;
      acfg_q          <= PORT_ACFG_RESET;
      counter_clear_q <= 1'b0;
    end else begin
      cfg_q           <= cfg_d;
      port_q          <= port_d;
      timing_q        <= timing_d;
      mrw_q           <= mrw_d;
      int_status_q    <= int_status_d;
      int_enable_q    <= int_enable_d;
      irq_q           <= |(int_status_d & int_enable_d);
      acfg_q          <= acfg_d;
      counter_clear_q <= counter_clear_d;
    end
  end

  // OUTPUTS
  assign prdata_o = (access && !pwrite_i) ? read_word : '0;
  assign pready_o = 1'b1;
  assign pslverr_o = access && (!mapped || (pwrite_i && (table_refused || cmd_refused
      || range_refused)));
  assign irq_o = irq_q;
  assign cfg_o = cfg_q;
  assign port_cfg_o = port_q;
  assign timing_o = timing_q;
  assign mrw_o = mrw_q;
  assign acfg_o = acfg_q;

  assign snapshot_clear_o = counter_clear_d;

  // ASSERTIONS
  logic                      watermark_legal;
  logic [4*QUEUE_IDX_W+15:0] watermark_fields;

  assign watermark_fields = {
    cfg_q.wr_high,
    cfg_q.wr_low,
    cfg_q.drain_min,
    cfg_q.drain_cycles,
    cfg_q.rt_reserve,
    cfg_q.idle_close
  };

  assign watermark_legal = (cfg_q.wr_low < cfg_q.wr_high) && (cfg_q.drain_min != '0)
      && ((LevelW'(cfg_q.wr_high) + LevelW'(cfg_q.rt_reserve)) <= LevelW'(QUEUE_DEPTH))
      && !reserve_low_q
      && ((LevelW'(cfg_q.drain_min) + LevelW'(cfg_q.wr_low)) <= LevelW'(cfg_q.wr_high))
      && (cfg_q.drain_cycles != '0);

  `FY_ASSERT_KNOWN(a_pslverr_known, pslverr_o, pclk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_irq_known, irq_o, pclk_i, rst_ni)
  `FY_ASSERT(a_refused_write_ignored, write && pslverr_o |=> $stable(timing_q) && $stable(mrw_q),
             pclk_i, rst_ni)
  `FY_ASSERT(a_refused_settle_kept, write && settle_refused |=> $stable(cfg_q.ref_settle), pclk_i,
             rst_ni)
  `FY_ASSERT(a_refused_watermark_kept, write && watermark_refused |=> $stable(watermark_fields),
             pclk_i, rst_ni)
  `FY_ASSERT(a_watermark_legal, watermark_legal, pclk_i, rst_ni)
  `FY_ASSERT(a_refused_ctrl_kept, write && boot_sp_refused |=> $stable(cfg_q), pclk_i, rst_ni)
  `FY_ASSERT(a_boot_sp_legal, 32'(cfg_q.boot_sp) < NUM_SP, pclk_i, rst_ni)
  `FY_ASSERT(a_refused_cmd_flagged, write && cmd_refused |=> int_status_q[INT_CMD_REFUSED], pclk_i,
             rst_ni)

`ifndef SYNTHESIS
  // Both interval rules hold for every stored table.
  for (genvar s = 0; s < NUM_SP; s++) begin : g_table_legal
    logic [     SpanW-1:0]              limit;
    logic [     SpanW-1:0]              precharge;
    logic [FirstWaits-1:0][TIMER_W-1:0] waits;
    logic                               legal;

    assign limit = SpanW'(timing_q[s].t_refipb) * SpanW'(XsrIntervals);
    assign precharge = SpanW'(wait_of(timing_q[s].t_rp)) + SpanW'(XsrMargin);
    assign waits = {
      timing_q[s].t_rfcab,
      timing_q[s].t_rfcpb,
      timing_q[s].t_pbr2pbr,
      timing_q[s].t_ras,
      timing_q[s].t_rtp,
      timing_q[s].t_wr,
      timing_q[s].t_xp
    };

    always_comb begin
      legal = (SpanW'(wait_of(timing_q[s].t_xsr)) + SpanW'(XsrMargin)) <= limit;
      for (int unsigned i = 0; i < FirstWaits; i++) begin
        legal = legal && ((SpanW'(wait_of(waits[i])) + precharge) <= limit);
      end
    end

    `FY_ASSERT(a_table_legal, legal, pclk_i, rst_ni)
  end
`endif

  for (genvar s = 0; s < NUM_SP; s++) begin : g_protect_check
    `FY_ASSERT(a_protected_timing_stable, $past(table_protect_i[s]) |-> $stable(timing_q[s]),
               pclk_i, rst_ni)
    `FY_ASSERT(a_protected_mrw_stable, $past(table_protect_i[s]) |-> $stable(mrw_q[s]), pclk_i,
               rst_ni)
  end

endmodule
