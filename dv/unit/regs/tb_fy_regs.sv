// Unit testbench for the register file and its clock crossings.
`timescale 1ps / 1ps

module tb_fy_regs;
  import fy_pkg::*;

  // PARAMETERS
  localparam int unsigned NumPorts = `TB_NUM_PORTS;
  localparam int unsigned RtReserveMin = `TB_RT_RESERVE_MIN;  // 16 builds P3RT, 0 P4

  // P3RT keeps PAGE.RT_RESERVE at 16 or more and no other floor is specified,
  // so a run with any other RtReserveMin stops at its start.
  localparam bit P3rt = (RtReserveMin != 0);
  localparam int unsigned ReserveFloor = P3rt ? 16 : 0;

  localparam int unsigned RandomAccesses = 3000;
  int unsigned range_refusals = 0;
  localparam int unsigned CopyTimeout = 2000;  // pclk cycles for a copy to reach cclk

  // CLOCKS
  logic        pclk = 1'b0;
  logic        cclk = 1'b0;
  int unsigned pclk_half = 5000;
  int unsigned cclk_half = 1562;
  bit          cclk_run = 1'b1;

  always begin
    #(pclk_half);
    pclk = ~pclk;
  end

  always begin
    #(cclk_half);
    if (cclk_run) cclk = ~cclk;
  end

  // RESETS
  // Both resets fall at 1 ps so that every flop sees an asserting edge. The
  // synchronizers start from random state, so their outputs are held high
  // until then.
  logic presetn = 1'b1;
  logic cresetn = 1'b1;
  logic reset_kick = 1'b1;

  initial begin
    #1;
    presetn = 1'b0;
    cresetn = 1'b0;
    aresetn = '0;
    reset_kick = 1'b0;
  end
  logic prst_n;
  logic crst_n;
  logic prst_sync_n;
  logic crst_sync_n;

  assign prst_n = prst_sync_n || reset_kick;
  assign crst_n = crst_sync_n || reset_kick;

  fy_reset_sync u_prst_sync (
      .clk_i (pclk),
      .rst_ni(presetn),
      .rst_no(prst_sync_n)
  );

  fy_reset_sync u_crst_sync (
      .clk_i (cclk),
      .rst_ni(cresetn),
      .rst_no(crst_sync_n)
  );

  // DUT
  logic                           psel = 1'b0;
  logic                           penable = 1'b0;
  logic                           pwrite = 1'b0;
  logic            [        11:0] paddr = '0;
  logic            [        31:0] pwdata = '0;
  logic            [         3:0] pstrb = '0;
  logic            [        31:0] prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           irq;
  logic                           wake;
  ctrl_cfg_t                      cfg;
  port_cfg_t       [NumPorts-1:0] port_cfg;
  logic                           sw_cmd_valid;
  sw_cmd_t                        sw_cmd;
  logic                           table_req = 1'b0;
  logic            [    SP_W-1:0] table_sp = '0;
  logic                           table_valid;
  timing_t                        table_timing;
  mrw_table_t                     table_mrw;
  ctrl_status_t                   status = '0;
  ctrl_event_t                    event_pulse = '0;
  logic                           status_busy;

  // PORT CLOCKS AND COUNTERS
  // Each port's counters stand in as a step count n, so a snapshot word can
  // be told apart from a torn or zero one.
  logic            [NumPorts-1:0] aclk = '0;
  logic            [NumPorts-1:0] aresetn = '1;
  logic            [NumPorts-1:0] arst_n;
  port_stats_t     [NumPorts-1:0] port_stats;
  logic            [NumPorts-1:0] stats_clear;
  port_acfg_t      [NumPorts-1:0] port_acfg;
  bit                             stats_run = 1'b0;
  longint unsigned                stats_n          [NumPorts];
  longint unsigned                stats_preset     [NumPorts];
  bit                             stats_preset_req [NumPorts];
  logic            [NumPorts-1:0] arst_sync_n;
  port_stats_t                    clear_seen       [NumPorts];
  int unsigned                    clear_count      [NumPorts];
  int unsigned                    aclk_half        [NumPorts];

  function automatic port_stats_t stats_of(input int unsigned p, input longint unsigned n);
    port_stats_t v;
    v.rd_bytes  = (64'(p + 1) << 48) | (64'(n) * 32);
    v.wr_bytes  = 64'(n) * 64 + 5;
    v.lat_sum   = 32'(n * 7);
    v.lat_max   = 16'(n);
    v.lat_count = 32'(n);
    return v;
  endfunction

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_clock
    initial begin
      aclk_half[p] = 1100 + 700 * p;
      forever begin
        #(aclk_half[p]);
        aclk[p] = ~aclk[p];
      end
    end

    fy_reset_sync u_arst_sync (
        .clk_i (aclk[p]),
        .rst_ni(aresetn[p]),
        .rst_no(arst_sync_n[p])
    );

    assign arst_n[p] = arst_sync_n[p] || reset_kick;

    always @(posedge aclk[p] or negedge arst_n[p]) begin
      if (!arst_n[p]) begin
        stats_n[p] <= 0;
      end else begin
        if (stats_clear[p]) begin
          clear_seen[p] = port_stats[p];
          clear_count[p]++;
          stats_n[p] <= stats_run ? 1 : 0;
        end else if (stats_preset_req[p]) begin
          stats_n[p] <= stats_preset[p];
          stats_preset_req[p] = 1'b0;
        end else begin
          stats_n[p] <= stats_n[p] + (stats_run ? 1 : 0);
        end
      end
    end

    assign port_stats[p] = stats_of(p, stats_n[p]);
  end

  fy_regs #(
      .NUM_PORTS     (NumPorts),
      .APB_ADDR_W    (12),
      .RT_RESERVE_MIN(RtReserveMin)
  ) u_dut (
      .pclk_i        (pclk),
      .prst_ni       (prst_n),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (3'b000),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .irq_o         (irq),
      .wake_o        (wake),
      .cclk_i        (cclk),
      .crst_ni       (crst_n),
      .cfg_o         (cfg),
      .port_cfg_o    (port_cfg),
      .sw_cmd_valid_o(sw_cmd_valid),
      .sw_cmd_o      (sw_cmd),
      .table_req_i   (table_req),
      .table_sp_i    (table_sp),
      .table_valid_o (table_valid),
      .table_timing_o(table_timing),
      .table_mrw_o   (table_mrw),
      .status_i      (status),
      .event_i       (event_pulse),
      .status_busy_o (status_busy),
      .aclk_i        (aclk),
      .arst_ni       (arst_n),
      .port_stats_i  (port_stats),
      .stats_clear_o (stats_clear),
      .port_acfg_o   (port_acfg)
  );

  // CHECK COUNTS
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // REGISTER MODEL
  // Written from the register table of the specification.
  logic [31:0] model[int unsigned];
  port_stats_t counter_model[NumPorts];  // counter registers of the last snapshot

  function automatic bit is_port_word(input int unsigned addr, output int unsigned port,
                                      output int unsigned offset);
    port   = (addr - 32'h100) >> 7;
    offset = addr & 32'h7F;
    return (addr >= 32'h100) && (addr < 32'h300)
        && ((offset <= 32'h10) || (offset >= 32'h20 && offset <= 32'h38) || (offset >= 32'h40));
  endfunction

  function automatic bit is_timing_word(input int unsigned addr, output int unsigned sp,
                                        output int unsigned index);
    sp    = (addr - 32'h400) >> 7;
    index = (addr & 32'h7F) >> 2;
    return (addr >= 32'h400) && (addr < 32'h580) && (index <= 20);
  endfunction

  function automatic bit is_mrw_word(input int unsigned addr, output int unsigned sp,
                                     output int unsigned index);
    sp    = (addr - 32'h600) >> 6;
    index = (addr & 32'h3F) >> 2;
    return (addr >= 32'h600) && (addr < 32'h6C0) && (index < 8);
  endfunction

  function automatic bit mapped(input int unsigned addr);
    int unsigned a;
    int unsigned b;
    return (addr <= 32'h048) || is_port_word(
        addr, a, b
    ) || is_timing_word(
        addr, a, b
    ) || is_mrw_word(
        addr, a, b
    );
  endfunction

  function automatic logic [31:0] rw_mask(input int unsigned addr);
    int unsigned a;
    int unsigned b;
    case (addr)
      32'h000: return 32'h0000_033F;
      32'h010: return 32'h0000_001F;
      32'h014: return 32'hFF3F_3F3F;
      32'h018: return 32'hFFFF_00FF;
      32'h01C: return 32'h0000_3FFF;
      32'h020: return 32'h0000_001F;
      32'h024: return 32'h00FF_FFFF;
      32'h028: return 32'h0000_FFFF;
      32'h02C: return 32'h0000_FFFF;
      32'h030: return 32'h00FF_FFFF;
      32'h034: return 32'hFFFF_00FF;
      32'h03C: return 32'h0000_01FF;
      32'h040: return 32'h0000_0002;
      default: ;
    endcase
    if (is_port_word(addr, a, b)) begin
      if (a >= NumPorts) return '0;
      case (b)
        32'h20, 32'h24, 32'h28, 32'h2C, 32'h30, 32'h34, 32'h38: return '0;
        32'h00, 32'h04, 32'h0C: return 32'h0000_FFFF;
        32'h08: return 32'h0000_3FFF;
        32'h10: return 32'h0000_00FF;
        default: return (b[2]) ? 32'h000F_FFFF : 32'h700F_FFFF;
      endcase
    end
    if (is_timing_word(addr, a, b)) return (b == 20) ? 32'h0000_0FFF : 32'h0000_00FF;
    if (is_mrw_word(addr, a, b)) return 32'hC0FF_FFFF;
    return '0;
  endfunction

  localparam int unsigned TimingReset[3][21] = '{
      '{6, 6, 14, 3, 14, 2, 7, 1, 2, 8, 4, 29, 68, 29, 4, 5, 3, 3, 70, 5, 78},
      '{3, 3, 7, 2, 7, 1, 4, 1, 1, 4, 3, 15, 34, 15, 2, 3, 2, 2, 35, 3, 39},
      '{2, 2, 4, 1, 4, 1, 2, 1, 1, 2, 2, 8, 17, 8, 1, 2, 1, 1, 18, 2, 19}
  };

  // WATERMARK is WR_HIGH 32, WR_LOW 8, DRAIN_MIN 24 and DRAIN_CYCLES 64 on P4,
  // and WR_HIGH 24 and DRAIN_MIN 16 on P3RT, whose PAGE.RT_RESERVE is 16.
  localparam logic [31:0] WatermarkReset = P3rt ? 32'h4010_0818 : 32'h4018_0820;
  localparam logic [31:0] PageReset = P3rt ? 32'h0000_1000 : 32'h0000_0000;

  function automatic logic [31:0] reset_value(input int unsigned addr);
    int unsigned a;
    int unsigned b;
    case (addr)
      32'h000: return 32'h0000_0010;
      32'h014: return WatermarkReset;
      32'h01C: return PageReset;
      32'h018: return 32'h0400_0004;
      32'h024: return 32'h0001_0000;
      32'h028: return 32'h0000_0010;
      32'h034: return 32'h1000_0000;
      32'h03C: return 32'h0000_00A0;
      default: ;
    endcase
    if (is_port_word(addr, a, b)) begin
      if (a >= NumPorts) return '0;
      case (b)
        32'h00:  return 32'h0000_0100;
        32'h04:  return 32'h0000_0040;
        32'h08:  return 32'h0000_1001;
        32'h0C:  return 32'h0000_0100;
        32'h40:  return 32'h7000_0000;
        32'h44:  return 32'h000F_FFFF;
        default: return '0;
      endcase
    end
    if (is_timing_word(addr, a, b)) return TimingReset[a][b];
    return '0;
  endfunction

  function automatic void model_reset();
    model.delete();
    for (int unsigned addr = 0; addr < 32'h1000; addr += 4) begin
      if (mapped(addr) && (rw_mask(addr) != 0)) model[addr] = reset_value(addr);
    end
    model[32'h00C] = '0;  // INT_STATUS
    for (int unsigned p = 0; p < NumPorts; p++) counter_model[p] = '0;
  endfunction

  function automatic logic [31:0] model_read(input int unsigned addr);
    logic [31:0] value;
    int unsigned port;
    int unsigned offset;
    case (addr)
      32'h004: begin
        value = '0;
        value[1:0] = status.cur_sp;
        value[2] = status.init_done;
        value[3] = status.switch_busy;
        value[4] = status.self_refresh;
        value[6:5] = status.power_down;
        value[7] = status.wm_timeout;
        value[8] = status.err_at_floor;
        return value;
      end
      32'h008: return '0;
      32'h038: return {status.err_count_ch1, status.err_count_ch0};
      32'h044: return status.err_total_ch0;
      32'h048: return status.err_total_ch1;
      default: ;
    endcase
    if (is_port_word(addr, port, offset) && port < NumPorts) begin
      case (offset)
        32'h20:  return counter_model[port].rd_bytes[31:0];
        32'h24:  return counter_model[port].rd_bytes[63:32];
        32'h28:  return counter_model[port].wr_bytes[31:0];
        32'h2C:  return counter_model[port].wr_bytes[63:32];
        32'h30:  return counter_model[port].lat_sum;
        32'h34:  return 32'(counter_model[port].lat_max);
        32'h38:  return counter_model[port].lat_count;
        default: ;
      endcase
    end
    return model.exists(addr) ? model[addr] : '0;
  endfunction

  // Expected cclk view, decoded from the model words or from their reset values
  localparam int unsigned CtrlWords[10] = '{
      32'h000, 32'h014, 32'h018, 32'h01C, 32'h020, 32'h024, 32'h028, 32'h02C, 32'h030, 32'h034
  };

  function automatic ctrl_cfg_t model_cfg(input bit at_reset = 1'b0);
    ctrl_cfg_t   c;
    logic [31:0] word[int unsigned];
    foreach (CtrlWords[i]) begin
      word[CtrlWords[i]] = at_reset ? reset_value(CtrlWords[i]) : model[CtrlWords[i]];
    end
    c.admit_en = word[32'h000][0];
    c.hash_en = word[32'h000][1];
    c.drain_mode = word[32'h000][2];
    c.auto_step_down = word[32'h000][3];
    c.refresh_en = word[32'h000][4];
    c.init_en = word[32'h000][5];
    c.boot_sp = word[32'h000][9:8];
    c.wr_high = word[32'h014][5:0];
    c.wr_low = word[32'h014][13:8];
    c.drain_min = word[32'h014][21:16];
    c.drain_cycles = word[32'h014][31:24];
    c.urgent_thresh = word[32'h018][7:0];
    c.queue_wait_bound = word[32'h018][31:16];
    c.idle_close = word[32'h01C][7:0];
    c.rt_reserve = word[32'h01C][13:8];
    c.ref_settle = word[32'h020][4:0];
    c.err_window = word[32'h024][23:0];
    c.err_thresh = word[32'h028][15:0];
    c.pd_idle = word[32'h02C][15:0];
    c.sr_idle = word[32'h030][23:0];
    c.rt_watermark = word[32'h034][7:0];
    c.rt_timeout = word[32'h034][31:16];
    return c;
  endfunction

  function automatic port_cfg_t model_port(input int unsigned p);
    port_cfg_t   c;
    int unsigned base;
    base = 32'h100 + 32'h80 * p;
    c.rate = model[base][15:0];
    c.burst = model[base+4][15:0];
    c.weight = model[base+8][7:0];
    c.hit_cap = model[base+8][13:8];
    c.starve_bound = model[base+12][15:0];
    c.deadline = model[base+16][7:0];
    for (int unsigned n = 0; n < NUM_REGIONS; n++) begin
      c.region[n].base = model[base+32'h40+8*n][19:0];
      c.region[n].enable = model[base+32'h40+8*n][28];
      c.region[n].read_ok = model[base+32'h40+8*n][29];
      c.region[n].write_ok = model[base+32'h40+8*n][30];
      c.region[n].limit = model[base+32'h44+8*n][19:0];
    end
    return c;
  endfunction

  function automatic timing_t model_timing(input int unsigned sp);
    logic [20*8+12-1:0] flat;
    for (int unsigned i = 0; i < 20; i++) begin
      flat[20*8+12-1-8*i-:8] = model[32'h400+32'h80*sp+4*i][7:0];
    end
    flat[11:0] = model[32'h400+32'h80*sp+80][11:0];
    return timing_t'(flat);
  endfunction

  function automatic mrw_table_t model_mrw(input int unsigned sp);
    mrw_table_t t;
    logic [31:0] w;
    for (int unsigned n = 0; n < 8; n++) begin
      w = model[32'h600+32'h40*sp+4*n];
      t[n].valid = w[31];
      t[n].after = w[30];
      t[n].addr = w[7:0];
      t[n].data = w[15:8];
      t[n].delay = w[23:16];
    end
    return t;
  endfunction

  // Every cclk copy must equal one pclk state that existed, so no torn word.
  ctrl_cfg_t ctrl_history[$];
  port_cfg_t port_history[NumPorts][$];

  function automatic void history_add();
    ctrl_history.push_back(model_cfg());
    for (int unsigned p = 0; p < NumPorts; p++) port_history[p].push_back(model_port(p));
  endfunction

  // Old states stay listed, because a copy sent before an APB reset may still land.
  function automatic void history_reset();
    model_reset();
    history_add();
  endfunction

  // APB AGENT
  // Signals change 1 ps after a rising edge, away from the sampling edge.
  task automatic apb_access(input bit is_write, input int unsigned addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = is_write;
    paddr   = addr[11:0];
    pwdata  = data;
    pstrb   = is_write ? strb : 4'h0;
    @(posedge pclk);
    #1;
    penable = 1'b1;
    @(negedge pclk);
    check(pready === 1'b1, "PREADY low in the access phase");
    rdata = prdata;
    err   = pslverr;
    @(posedge pclk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Range rules of the registers: BOOT_SP from 0 to 2, SETTLE from -8 to +6, tXSR + 3 (on a tXSR
  // or tREFIpb write) and W + tRP + 3 (on any write) at most seven times
  // tREFIpb in each timing table after the write, where W is the longest of
  // tRFCab, tRFCpb, tpbR2pbR, tRAS, tRTP, tWR and tXP and a wait of 0 is
  // taken as 1, and the watermark rules WR_LOW < WR_HIGH <= 48 - RT_RESERVE,
  // 1 <= DRAIN_MIN <= WR_HIGH - WR_LOW, DRAIN_CYCLES above zero and, on P3RT,
  // RT_RESERVE at least 16.
  localparam int unsigned EntryWaitIndex[7] = '{12, 11, 13, 2, 3, 4, 16};

  function automatic int unsigned timing_after(input int unsigned addr, input logic [31:0] after,
                                               input int unsigned sp, input int unsigned index);
    int unsigned field_addr;
    field_addr = 32'h400 + 32'h80 * sp + 4 * index;
    return (field_addr == addr) ? int'(after) : int'(model[field_addr]);
  endfunction

  function automatic bit range_refused(input int unsigned addr, input logic [31:0] data,
                                       input logic [3:0] strb);
    logic [31:0] mask;
    logic [31:0] after;
    logic [31:0] watermark;
    int          settle;
    int          high;
    int          low;
    int          reserve;
    int          drain_min;
    int          drain_cycles;
    int unsigned sp;
    int unsigned index;
    int unsigned xsr;
    int unsigned refi;
    int unsigned longest;
    int unsigned rp;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    if (!model.exists(addr)) return 1'b0;
    after = (model[addr] & ~mask) | (data & mask & rw_mask(addr));
    if (addr == 32'h000) return after[9:8] == 2'd3;
    if (addr == 32'h020) begin
      settle = int'($signed(after[4:0]));
      return settle > 6 || settle < -8;
    end
    if (addr == 32'h014 || addr == 32'h01C) begin
      watermark = (addr == 32'h014) ? after : model[32'h014];
      high = int'(watermark[5:0]);
      low = int'(watermark[13:8]);
      drain_min = int'(watermark[21:16]);
      drain_cycles = int'(watermark[31:24]);
      reserve = (addr == 32'h01C) ? int'(after[13:8]) : int'(model[32'h01C][13:8]);
      return low >= high || high > 48 - reserve || drain_min < 1 || drain_min > high - low ||
          drain_cycles == 0 || reserve < int'(ReserveFloor);
    end
    if (is_timing_word(addr, sp, index)) begin
      refi = timing_after(addr, after, sp, 20);
      xsr  = timing_after(addr, after, sp, 18);
      if (xsr == 0) xsr = 1;
      if ((index == 18 || index == 20) && xsr + 3 > 7 * refi) return 1'b1;
      longest = 1;
      foreach (EntryWaitIndex[k]) begin
        if (timing_after(addr, after, sp, EntryWaitIndex[k]) > longest) begin
          longest = timing_after(addr, after, sp, EntryWaitIndex[k]);
        end
      end
      rp = timing_after(addr, after, sp, 1);
      if (rp == 0) rp = 1;
      return longest + rp + 3 > 7 * refi;
    end
    return 1'b0;
  endfunction

  // Write with the model update and the PSLVERR rule the model predicts. A
  // CMD write refused on the bus sets CMD_REFUSED.
  task automatic apb_write(input int unsigned addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic [31:0] mask;
    bit          err;
    bit          refused;
    refused = expect_err || !mapped(addr) || range_refused(addr, data, strb);
    if (refused && !expect_err && mapped(addr)) range_refusals++;
    apb_access(1'b1, addr, data, strb, rdata, err);
    check(err == refused, $sformatf("write 0x%03x PSLVERR %0d, expected %0d", addr, err, refused));
    if (err && addr == 32'h008) model[32'h00C][3] = 1'b1;
    if (!err && mapped(addr)) begin
      mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      if (addr == 32'h00C) begin
        model[addr] = model[addr] & ~(data & mask);
      end else if (model.exists(addr)) begin
        model[addr] = (model[addr] & ~(mask & rw_mask(addr))) | (data & mask & rw_mask(addr));
        history_add();
      end
    end
  endtask

  task automatic apb_read(input int unsigned addr, output logic [31:0] data, output bit err);
    apb_access(1'b0, addr, '0, '0, data, err);
  endtask

  task automatic apb_check(input int unsigned addr);
    logic [31:0] data;
    bit          err;
    apb_read(addr, data, err);
    check(err == !mapped(addr), $sformatf("read 0x%03x PSLVERR %0d", addr, err));
    if (addr == 32'h004) data[9] = 1'b0;  // CMD_PENDING is checked on its own
    if (addr == 32'h040) data[31] = 1'b0;  // BUSY is checked on its own
    check(data == model_read(addr), $sformatf(
          "read 0x%03x = 0x%08x, expected 0x%08x", addr, data, model_read(addr)));
  endtask

  // CCLK MONITORS
  ctrl_cfg_t   cfg_seen;
  port_cfg_t   port_seen        [NumPorts];
  sw_cmd_t     cmd_seen         [       $];
  int unsigned cancel_count = 0;
  int unsigned cfg_changes = 0;

  always @(posedge cclk) begin
    if (crst_n) begin
      if (cfg != cfg_seen) begin
        cfg_changes++;
        check(cfg inside {ctrl_history}, "cclk control copy is not a whole pclk state");
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (port_cfg[p] != port_seen[p]) begin
          check(port_cfg[p] inside {port_history[p]}, $sformatf(
                "cclk copy of port %0d is not a whole pclk state", p));
        end
      end
      if (sw_cmd_valid) begin
        if (sw_cmd.op == SW_NONE) cancel_count++;
        else cmd_seen.push_back(sw_cmd);
      end
    end else begin
      check(cfg == model_cfg(1'b1), "control copy not at reset value in cclk reset");
    end
    cfg_seen = cfg;
    for (int unsigned p = 0; p < NumPorts; p++) port_seen[p] = port_cfg[p];
  end

  // Bench side of the table request
  task automatic table_copy(input int unsigned sp, input bit release_after,
                            input bit at_edge = 1'b0);
    int unsigned waited = 0;
    if (!at_edge) @(posedge cclk);
    #1;
    table_sp  = SP_W'(sp);
    table_req = 1'b1;
    do begin
      @(posedge cclk);
      waited++;
    end while (!table_valid && waited < CopyTimeout * 8);
    check(table_valid, $sformatf("no table copy for SP%0d", sp));
    check(table_timing == model_timing(sp), $sformatf("timing table of SP%0d differs", sp));
    check(table_mrw == model_mrw(sp), $sformatf("MRW table of SP%0d differs", sp));
    if (release_after) begin
      #1;
      table_req = 1'b0;
    end
  endtask

  task automatic pclk_wait(input int unsigned cycles);
    repeat (cycles) @(posedge pclk);
  endtask

  task automatic wait_copied();
    int unsigned waited = 0;
    pclk_wait(3);
    while (wake && waited < CopyTimeout) begin
      @(posedge pclk);
      waited++;
    end
    check(!wake, "wake_o stays high, a transfer never completes");
    repeat (4) @(posedge cclk);
    waited = 0;
    while (!acfg_matches() && waited < CopyTimeout) begin
      @(posedge pclk);
      waited++;
    end
  endtask

  function automatic bit acfg_matches();
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (!arst_n[p] || port_acfg[p].rt_limit != model[32'h03C][RT_LIMIT_W-1:0]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_cclk_view();
    check(acfg_matches(), "aclk copy of RT_LIMIT differs from the register");
    check(cfg == model_cfg(), "cclk control copy differs from the registers");
    for (int unsigned p = 0; p < NumPorts; p++) begin
      check(port_cfg[p] == model_port(p), $sformatf("cclk copy of port %0d differs", p));
    end
  endtask

  // TESTS
  // WATERMARK and PAGE fields at reset, field by field from the register table
  function automatic bit reset_watermarks(input ctrl_cfg_t c);
    return c.wr_high == (P3rt ? 24 : 32) && c.wr_low == 8 && c.drain_min == (P3rt ? 16 : 24)
        && c.drain_cycles == 64 && c.idle_close == 0 && c.rt_reserve == ReserveFloor;
  endfunction

  task automatic test_reset_values();
    logic      [31:0] watermark;
    logic      [31:0] page;
    bit               err;
    ctrl_cfg_t        fields;
    for (int unsigned addr = 0; addr < 32'h1000; addr += 4) begin
      if (mapped(addr)) apb_check(addr);
    end
    apb_read(32'h014, watermark, err);
    apb_read(32'h01C, page, err);
    fields              = '0;
    fields.wr_high      = watermark[5:0];
    fields.wr_low       = watermark[13:8];
    fields.drain_min    = watermark[21:16];
    fields.drain_cycles = watermark[31:24];
    fields.idle_close   = page[7:0];
    fields.rt_reserve   = page[13:8];
    check(reset_watermarks(fields), $sformatf(
          "WATERMARK %08x or PAGE %08x not at reset value", watermark, page));
    wait_copied();
    check_cclk_view();
    check(reset_watermarks(cfg), "WATERMARK or PAGE fields of the cclk copy not at reset value");
  endtask

  task automatic test_unmapped();
    int unsigned list[] = '{
        32'h04C,
        32'h0FC,
        32'h114,
        32'h13C,
        32'h194,
        32'h454,
        32'h4FC,
        32'h580,
        32'h5FC,
        32'h620,
        32'h6C0,
        32'h700,
        32'hFFC
    };
    logic [31:0] data;
    bit err;
    foreach (list[i]) begin
      apb_read(list[i], data, err);
      check(err && data == 0, $sformatf(
            "unmapped read 0x%03x: err %0d data 0x%08x", list[i], err, data));
      apb_write(list[i], 32'hFFFF_FFFF);
    end
    // A port the variant does not have reads zero without an error.
    if (NumPorts < MAX_PORTS) begin
      apb_write(32'h100 + 32'h80 * (MAX_PORTS - 1), 32'h1234);
      apb_check(32'h100 + 32'h80 * (MAX_PORTS - 1));
    end
  endtask

  task automatic test_random_access();
    int unsigned addr;
    for (int unsigned i = 0; i < RandomAccesses; i++) begin
      do
      addr = $urandom_range(32'h6FF, 0) & ~32'h3;
      while (addr inside {32'h008, 32'h00C, 32'h040});
      if ($urandom_range(1)) begin
        apb_write(addr, $urandom(), 4'($urandom_range(15)));
      end else begin
        apb_check(addr);
      end
    end
    wait_copied();
    check_cclk_view();
  endtask

  // Short bursts to one group, so that writes land in every cycle of a transfer
  task automatic test_write_bursts();
    int unsigned group_addr[] = '{32'h014, 32'h018, 32'h01C, 32'h024, 32'h02C, 32'h034};
    for (int unsigned i = 0; i < 150; i++) begin
      repeat ($urandom_range(
          4, 1
      )) begin
        apb_write(group_addr[$urandom_range(group_addr.size()-1)], $urandom());
        pclk_wait($urandom_range(2));
      end
      if ($urandom_range(1)) apb_write(32'h100 + 32'h80 * $urandom_range(NumPorts - 1), $urandom());
      wait_copied();
      check_cclk_view();
    end
  endtask

  task automatic test_command();
    logic [31:0] data;
    bit          err;
    cmd_seen.delete();
    // cclk is stopped so that the command stays pending
    cclk_run = 1'b0;
    apb_write(32'h008, 32'h0000_0021);  // switch to SP2
    apb_read(32'h004, data, err);
    check(data[9], "CMD_PENDING not set after a command");
    apb_write(32'h00C, 32'hF);
    apb_write(32'h008, 32'h0000_0011, 4'hF, 1'b1);
    check(wake, "wake_o low with a command pending");
    apb_read(32'h00C, data, err);
    check(data[3], "CMD_REFUSED not set by a CMD write refused with PSLVERR");
    cclk_run = 1'b1;
    wait_copied();
    apb_read(32'h004, data, err);
    check(!data[9], "CMD_PENDING still set after the command was taken");
    check(cmd_seen.size() == 1, $sformatf("%0d commands seen, expected 1", cmd_seen.size()));
    if (cmd_seen.size() == 1) begin
      check(cmd_seen[0].op == SW_SWITCH && cmd_seen[0].sp == 2, "command word differs");
    end
    apb_write(32'h00C, 32'hF);
    apb_write(32'h008, 32'h0000_0000);
    apb_write(32'h008, 32'h0000_0003, 4'h2);
    wait_copied();
    check(cmd_seen.size() == 1, "a command with OP zero or no byte 0 strobe was sent");
    apb_read(32'h00C, data, err);
    check(!data[3], "CMD_REFUSED set by an ignored CMD write");
    apb_write(32'h008, 32'h0000_0002);
    wait_copied();
    check(cmd_seen.size() == 2 && cmd_seen[1].op == SW_SR_ENTER, "self-refresh entry not sent");
  endtask

  // Range checks at their edges, on a table that is neither locked nor active
  task automatic test_range_checks();
    logic [31:0] data;
    bit          err;
    int          level;
    for (int value = 0; value < 32; value++) begin
      level = (value >= 16) ? value - 32 : value;
      apb_write(32'h020, 32'(value), 4'hF, 1'b0);
      apb_read(32'h020, data, err);
      check(int'($signed(data[4:0])) >= -8 && int'($signed(data[4:0])) <= 6, $sformatf(
            "SETTLE reads %0d after writing %0d", $signed(data[4:0]), level));
    end
    apb_write(32'h020, 32'h0000_0007, 4'h2);  // byte 0 not written, value kept
    // SP1 with every wait of the entry rule at 0. tREFIpb goes up first,
    // which no rule refuses.
    apb_write(32'h4D0, 32'd4095);
    apb_write(32'h484, 32'd0);
    foreach (EntryWaitIndex[k]) apb_write(32'h480 + 4 * EntryWaitIndex[k], 32'd0);
    // tREFIpb 10 takes tXSR up to 67
    apb_write(32'h4C8, 32'd0);
    apb_write(32'h4D0, 32'd10);
    apb_write(32'h4C8, 32'd67);
    apb_read(32'h4C8, data, err);
    check(data[7:0] == 67, "tXSR 67 with tREFIpb 10 not taken");
    apb_write(32'h4C8, 32'd68);
    apb_read(32'h4C8, data, err);
    check(data[7:0] == 67, "tXSR 68 with tREFIpb 10 taken");
    apb_write(32'h4D0, 32'd9);
    apb_read(32'h4D0, data, err);
    check(data[11:0] == 10, "tREFIpb 9 with tXSR 67 taken");
    // tREFIpb 1 takes tXSR up to 4, and tXSR 0 counts as 1
    apb_write(32'h4C8, 32'd0);
    apb_write(32'h4D0, 32'd0);
    apb_read(32'h4D0, data, err);
    check(data[11:0] == 10, "tREFIpb 0 with tXSR 0 taken");
    apb_write(32'h4D0, 32'd1);
    apb_read(32'h4D0, data, err);
    check(data[11:0] == 1, "tREFIpb 1 with tXSR 0 not taken");
    apb_write(32'h4C8, 32'd4);
    apb_read(32'h4C8, data, err);
    check(data[7:0] == 4, "tXSR 4 with tREFIpb 1 not taken");
    apb_write(32'h4C8, 32'd5);
    apb_read(32'h4C8, data, err);
    check(data[7:0] == 4, "tXSR 5 with tREFIpb 1 taken");
    apb_write(32'h4C8, 32'd0);
    test_entry_rule();
    apb_write(32'h4D0, 32'd39);
    apb_write(32'h4C8, 32'd35);
    check(range_refusals >= 6, $sformatf("%0d range refusals seen", range_refusals));
  endtask

  // Self-refresh entry rule on SP1, from tREFIpb 1 and every wait at 0. With
  // tREFIpb 10, W + tRP + 3 may reach 70, and each wait of W is tried one
  // past that edge.
  task automatic test_entry_rule();
    int unsigned refusals;
    int unsigned addr;
    refusals = range_refusals;
    rule_case(32'h484, 32'd4, 4'hF, 1'b1, "tRP 4 with tREFIpb 1, as waits of 0 count as 1");
    rule_case(32'h4C0, 32'd3, 4'hF, 1'b0, "tXP 3 with tREFIpb 1");
    rule_case(32'h4C0, 32'd4, 4'hF, 1'b1, "tXP 4 with tREFIpb 1 and tRP 0");
    rule_case(32'h4D0, 32'd10, 4'hF, 1'b0, "tREFIpb 10");
    rule_case(32'h484, 32'd4, 4'hF, 1'b0, "tRP 4 with tREFIpb 10");
    rule_case(32'h4C0, 32'd0, 4'hF, 1'b0, "tXP back to 0");
    foreach (EntryWaitIndex[k]) begin
      addr = 32'h480 + 4 * EntryWaitIndex[k];
      rule_case(addr, 32'd64, 4'hF, 1'b1, $sformatf("wait %0d at 64 with tRP 4", k));
      rule_case(addr, 32'd63, 4'hF, 1'b0, $sformatf("wait %0d at 63 with tRP 4", k));
      rule_case(32'h484, 32'd5, 4'hF, 1'b1, $sformatf("tRP 5 with wait %0d at 63", k));
      rule_case(32'h4D0, 32'd9, 4'hF, 1'b1, $sformatf("tREFIpb 9 with wait %0d at 63", k));
      rule_case(32'h4D0, 32'h0000_0109, 4'h1, 1'b1, $sformatf(
                "tREFIpb lane 0 to 9 with wait %0d at 63", k));
      rule_case(addr, 32'h0000_FF00, 4'h2, 1'b0, $sformatf("wait %0d, lane 1 only", k));
      rule_case(addr, 32'd0, 4'hF, 1'b0, $sformatf("wait %0d back to 0", k));
    end
    rule_case(32'h484, 32'd0, 4'hF, 1'b0, "tRP back to 0");
    check(range_refusals - refusals == 2 + 4 * 7, $sformatf(
          "%0d entry rule refusals seen, expected %0d", range_refusals - refusals, 2 + 4 * 7));
  endtask

  // Watermark rules at their edges. Each case states whether it must be
  // refused, so the model's rule is checked against the intent as well as
  // the design against the model. A refused write leaves the old word.
  function automatic logic [31:0] watermark_word(input int unsigned high, input int unsigned low,
                                                 input int unsigned drain_min,
                                                 input int unsigned drain_cycles);
    return {8'(drain_cycles), 2'b0, 6'(drain_min), 2'b0, 6'(low), 2'b0, 6'(high)};
  endfunction

  task automatic rule_case(input int unsigned addr, input logic [31:0] data,
                                input logic [3:0] strb, input bit refuse, input string what);
    logic [31:0] old_word;
    logic [31:0] mask;
    logic [31:0] data_read;
    bit          err;
    old_word = model[addr];
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}} & rw_mask(addr);
    check(range_refused(addr, data, strb) == refuse, $sformatf(
          "model rule disagrees with the case: %s", what));
    apb_write(addr, data, strb);
    apb_read(addr, data_read, err);
    check(data_read == (refuse ? old_word : (old_word & ~mask) | (data & mask)), $sformatf(
          "%s: 0x%03x reads %08x after the write", what, addr, data_read));
  endtask

  task automatic test_watermark_rules();
    logic [31:0] data;
    bit          err;
    int unsigned refusals;
    apb_write(32'h00C, 32'h1F);
    apb_write(32'h01C, {18'h0, 6'(ReserveFloor), 8'h05});
    apb_write(32'h014, watermark_word(32, 8, 8, 64));
    refusals = range_refusals;

    // WATERMARK alone, RT_RESERVE at its floor
    rule_case(32'h014, watermark_word(20, 20, 1, 64), 4'hF, 1'b1, "WR_LOW equal to WR_HIGH");
    rule_case(32'h014, watermark_word(20, 21, 1, 64), 4'hF, 1'b1, "WR_LOW above WR_HIGH");
    rule_case(32'h014, watermark_word(20, 19, 1, 64), 4'hF, 1'b0, "WR_LOW one below WR_HIGH");
    rule_case(32'h014, watermark_word(49 - ReserveFloor, 8, 8, 64), 4'hF, 1'b1, $sformatf(
              "WR_HIGH %0d with reserve %0d", 49 - ReserveFloor, ReserveFloor));
    rule_case(32'h014, watermark_word(63, 8, 8, 64), 4'hF, 1'b1, "WR_HIGH 63");
    rule_case(32'h014, watermark_word(48 - ReserveFloor, 8, 8, 64), 4'hF, 1'b0, $sformatf(
              "WR_HIGH %0d with reserve %0d", 48 - ReserveFloor, ReserveFloor));
    rule_case(32'h014, watermark_word(32, 8, 0, 64), 4'hF, 1'b1, "DRAIN_MIN zero");
    rule_case(32'h014, watermark_word(32, 8, 25, 64), 4'hF, 1'b1, "DRAIN_MIN above the gap");
    rule_case(32'h014, watermark_word(32, 8, 24, 64), 4'hF, 1'b0, "DRAIN_MIN equal to the gap");
    rule_case(32'h014, watermark_word(32, 8, 1, 64), 4'hF, 1'b0, "DRAIN_MIN one");
    rule_case(32'h014, watermark_word(32, 8, 8, 0), 4'hF, 1'b1, "DRAIN_CYCLES zero");
    rule_case(32'h014, watermark_word(32, 8, 8, 1), 4'hF, 1'b0, "DRAIN_CYCLES one");
    rule_case(32'h014, watermark_word(32, 8, 8, 255), 4'hF, 1'b0, "DRAIN_CYCLES 255");

    // byte strobes: only the written lanes count
    rule_case(32'h014, watermark_word(0, 0, 0, 0), 4'h8, 1'b1, "DRAIN_CYCLES lane zero");
    rule_case(32'h014, watermark_word(8, 0, 0, 0), 4'h1, 1'b1, "WR_HIGH lane at WR_LOW");
    rule_case(32'h014, watermark_word(30, 0, 0, 0), 4'h1, 1'b0, "WR_HIGH lane 30");
    rule_case(32'h014, watermark_word(0, 0, 23, 0), 4'h4, 1'b1, "DRAIN_MIN lane above gap");
    rule_case(32'h014, watermark_word(0, 0, 22, 0), 4'h4, 1'b0, "DRAIN_MIN lane at gap");
    rule_case(32'h014, watermark_word(0, 30, 0, 0), 4'h0, 1'b0, "no lane written");

    // RT_RESERVE against WR_HIGH, through PAGE
    if (!P3rt) begin
      rule_case(32'h014, watermark_word(40, 8, 8, 64), 4'hF, 1'b0, "WR_HIGH 40");
      rule_case(32'h01C, 32'h0000_0807, 4'hF, 1'b0, "RT_RESERVE 8 with WR_HIGH 40");
      rule_case(32'h01C, 32'h0000_0907, 4'hF, 1'b1, "RT_RESERVE 9 with WR_HIGH 40");
      rule_case(32'h01C, 32'h0000_3F09, 4'h1, 1'b0, "IDLE_CLOSE lane beside a high reserve");
      rule_case(32'h01C, 32'h0000_3F00, 4'h2, 1'b1, "RT_RESERVE lane 63");
      rule_case(32'h014, watermark_word(41, 8, 8, 64), 4'hF, 1'b1, "WR_HIGH 41 with reserve 8");
      rule_case(32'h01C, 32'h0000_0000, 4'hF, 1'b0, "RT_RESERVE back to zero");
      rule_case(32'h014, watermark_word(32, 8, 8, 64), 4'hF, 1'b0, "WR_HIGH 32");
      rule_case(32'h01C, 32'h0000_0F07, 4'hF, 1'b0, "RT_RESERVE 15 with no floor");
      rule_case(32'h01C, 32'h0000_0007, 4'hF, 1'b0, "RT_RESERVE 0 with no floor");
    end else begin
      // WR_HIGH 32 leaves room for a reserve of 16, so below 16 only the floor refuses.
      rule_case(32'h014, watermark_word(32, 8, 8, 64), 4'hF, 1'b0, "WR_HIGH 32 with reserve 16");
      rule_case(32'h01C, 32'h0000_0F07, 4'hF, 1'b1, "RT_RESERVE 15, below the floor");
      rule_case(32'h01C, 32'h0000_0007, 4'hF, 1'b1, "RT_RESERVE 0, below the floor");
      rule_case(32'h01C, 32'h0000_0F00, 4'h2, 1'b1, "RT_RESERVE lane 15");
      rule_case(32'h01C, 32'h0000_0009, 4'h1, 1'b0, "IDLE_CLOSE lane beside the floor");
      rule_case(32'h01C, 32'h0000_1107, 4'hF, 1'b1, "RT_RESERVE 17 with WR_HIGH 32");
      rule_case(32'h01C, 32'h0000_1007, 4'hF, 1'b0, "RT_RESERVE 16 with WR_HIGH 32");
      rule_case(32'h014, watermark_word(33, 8, 8, 64), 4'hF, 1'b1, "WR_HIGH 33 with reserve 16");
      rule_case(32'h014, watermark_word(24, 8, 16, 64), 4'hF, 1'b0, "P3RT reset watermarks");
      rule_case(32'h01C, 32'h0000_1807, 4'hF, 1'b0, "RT_RESERVE 24 with WR_HIGH 24");
      rule_case(32'h01C, 32'h0000_1907, 4'hF, 1'b1, "RT_RESERVE 25 with WR_HIGH 24");
      rule_case(32'h01C, 32'h0000_1007, 4'hF, 1'b0, "RT_RESERVE from 24 back to 16");
    end

    check(range_refusals - refusals == (P3rt ? 16 : 13), $sformatf(
          "%0d watermark refusals seen, expected %0d", range_refusals - refusals, P3rt ? 16 : 13));
    apb_read(32'h00C, data, err);
    check(!data[3], "CMD_REFUSED set by a refused watermark write");
    wait_copied();
    check_cclk_view();
    apb_write(32'h014, 32'h4008_0820);
  endtask

  // BOOT_SP 3 names no table. The write is refused whole, so the other CTRL
  // fields it carries are kept too, and no control copy goes to cclk.
  task automatic test_boot_sp_rule();
    logic [31:0] data;
    bit          err;
    int unsigned refusals;
    int unsigned copies;
    apb_write(32'h00C, 32'h1F);
    apb_write(32'h000, 32'h0000_0115);
    wait_copied();
    refusals = range_refusals;
    copies   = cfg_changes;
    rule_case(32'h000, 32'h0000_0300, 4'hF, 1'b1, "BOOT_SP 3");
    rule_case(32'h000, 32'h0000_032A, 4'hF, 1'b1, "BOOT_SP 3 with the other fields changed");
    rule_case(32'h000, 32'h0000_0300, 4'h2, 1'b1, "BOOT_SP lane 1 at 3");
    rule_case(32'h000, 32'h0000_FF00, 4'h2, 1'b1, "lane 1 all ones");
    rule_case(32'h000, 32'hFFFF_FFFF, 4'hF, 1'b1, "all ones");
    check(range_refusals - refusals == 5, $sformatf(
          "%0d BOOT_SP refusals seen, expected 5", range_refusals - refusals));
    apb_read(32'h00C, data, err);
    check(!data[3], "CMD_REFUSED set by a refused CTRL write");
    wait_copied();
    check(cfg_changes == copies, "a refused CTRL write reached the cclk copy");
    check_cclk_view();

    rule_case(32'h000, 32'h0000_032A, 4'h1, 1'b0, "lane 0 only beside a BOOT_SP of 3");
    rule_case(32'h000, 32'h0000_0200, 4'h2, 1'b0, "BOOT_SP lane 1 at 2");
    rule_case(32'h000, 32'h0000_0011, 4'hF, 1'b0, "BOOT_SP 0");
    rule_case(32'h000, 32'h0000_0111, 4'hF, 1'b0, "BOOT_SP 1");
    rule_case(32'h000, 32'h0000_0211, 4'hF, 1'b0, "BOOT_SP 2");
    check(range_refusals - refusals == 5, "a CTRL write with BOOT_SP below 3 refused");
    wait_copied();
    check_cclk_view();
    check(cfg.boot_sp == SP2, "cclk copy of BOOT_SP differs");
    apb_write(32'h000, 32'h0000_0010);
    wait_copied();
  endtask

  task automatic test_tables();
    int unsigned addr;
    // Random contents first
    for (int unsigned sp = 0; sp < NUM_SP; sp++) begin
      for (int unsigned i = 0; i <= 20; i++) apb_write(32'h400 + 32'h80 * sp + 4 * i, $urandom());
      for (int unsigned n = 0; n < 8; n++) apb_write(32'h600 + 32'h40 * sp + 4 * n, $urandom());
    end
    for (int unsigned sp = 0; sp < NUM_SP; sp++) begin
      table_copy(sp, 1'b0);
      pclk_wait(4);
      // The locked table refuses writes, the others take them
      for (int unsigned other = 0; other < NUM_SP; other++) begin
        addr = 32'h400 + 32'h80 * other + 4 * $urandom_range(20);
        apb_write(addr, $urandom(), 4'hF, other == sp);
        addr = 32'h600 + 32'h40 * other + 4 * $urandom_range(7);
        apb_write(addr, $urandom(), 4'hF, other == sp);
      end
      @(posedge cclk);
      #1;
      table_req = 1'b0;
      pclk_wait(30);
      apb_write(32'h400 + 32'h80 * sp, $urandom());
    end
    // Active set point after INIT_DONE
    status.init_done = 1'b1;
    status.cur_sp = SP1;
    pclk_wait(40);
    apb_check(32'h004);
    apb_write(32'h480, 32'h11, 4'hF, 1'b1);
    apb_write(32'h640, 32'h11, 4'hF, 1'b1);
    apb_write(32'h400, 32'h11);
    status.init_done = 1'b0;
    pclk_wait(40);
    apb_write(32'h480, 32'h12);
    // Back to back requests for one table
    table_copy(2, 1'b1);
    table_copy(2, 1'b1);
    table_copy(0, 1'b1);
  endtask

  task automatic test_interrupts();
    logic [31:0] data;
    bit          err;
    apb_write(32'h010, 32'h0000_0005);
    for (int unsigned b = 0; b < fy_regs_pkg::INT_BITS; b++) begin
      @(posedge cclk);
      #1;
      event_pulse = ctrl_event_t'(5'b1 << (4 - b));  // struct order is MSB first
      @(posedge cclk);
      #1;
      event_pulse = '0;
      pclk_wait(20);
      model[32'h00C][b] = 1'b1;
      apb_check(32'h00C);
      check(irq == |(model[32'h00C] & model[32'h010]), "irq_o differs from enabled status");
    end
    // Two events in consecutive cycles both arrive
    apb_write(32'h00C, 32'h1F);
    @(posedge cclk);
    #1;
    event_pulse = '{switch_done: 1'b1, default: 1'b0};
    @(posedge cclk);
    #1;
    event_pulse = '{init_done: 1'b1, default: 1'b0};
    @(posedge cclk);
    #1;
    event_pulse = '0;
    pclk_wait(30);
    model[32'h00C] = 32'h5;
    apb_check(32'h00C);
    apb_write(32'h00C, 32'h1);
    apb_check(32'h00C);
    check(irq, "irq_o low with INIT_DONE enabled and set");
    apb_write(32'h00C, 32'h4);
    pclk_wait(2);
    check(!irq, "irq_o high with no enabled status bit");
  endtask

  // STATUS AND EVENTS BEFORE A CLOCK STOP
  // cclk is stopped in the first cycle with status_busy_o low, and pclk must
  // then show the new status word and the event without any further cclk edge.
  task automatic wait_status_delivered(input string what);
    int unsigned waited = 0;
    while (status_busy && waited < CopyTimeout) begin
      @(posedge cclk);
      waited++;
    end
    check(!status_busy, $sformatf("%s: status_busy_o still high", what));
    cclk_run = 1'b0;
  endtask

  task automatic test_status_busy();
    wait_status_delivered("settled status");
    cclk_run = 1'b1;
    for (int unsigned round = 0; round < 8; round++) begin
      string what;
      what = $sformatf("status round %0d", round);
      @(posedge cclk);
      #1;
      status.cur_sp       = SP_W'($urandom_range(2));
      status.self_refresh = ~status.self_refresh;
      status.power_down   = 2'($urandom);
      #1;
      check(status_busy, $sformatf("%s: status_busy_o low after a status change", what));
      wait_status_delivered(what);
      pclk_wait(4);
      apb_check(32'h004);
      cclk_run = 1'b1;

      what = $sformatf("event round %0d", round);
      @(posedge cclk);
      #1;
      event_pulse = ctrl_event_t'(5'b1 << (round % fy_regs_pkg::INT_BITS));
      #1;
      check(status_busy, $sformatf("%s: status_busy_o low with an event", what));
      @(posedge cclk);
      #1;
      event_pulse = '0;
      wait_status_delivered(what);
      pclk_wait(4);
      model[32'h00C][fy_regs_pkg::INT_BITS-1-(round%fy_regs_pkg::INT_BITS)] = 1'b1;
      apb_check(32'h00C);
      apb_write(32'h00C, 32'h1F);
      apb_check(32'h00C);
      cclk_run = 1'b1;
    end
  endtask

  task automatic test_wake_with_stopped_clock();
    cclk_run = 1'b0;
    apb_write(32'h02C, 32'h55);
    pclk_wait(20);
    check(wake, "wake_o low while a change waits for a stopped cclk");
    cclk_run = 1'b1;
    wait_copied();
    check_cclk_view();
  endtask

  task automatic test_apb_reset();
    logic        [31:0] data;
    bit                 err;
    int unsigned        cancels;
    // Traffic in flight: a held table lock, a command and changes on their way
    apb_write(32'h000, 32'h0000_0025);
    apb_write(32'h110, 32'h7);
    table_copy(1, 1'b0);
    apb_write(32'h008, 32'h0000_0001);
    apb_write(32'h014, 32'h4004_1020);
    cancels = cancel_count;
    #($urandom_range(9000, 1000));
    presetn = 1'b0;
    history_reset();
    #(3 * 2 * pclk_half + 1);
    presetn = 1'b1;
    // Access in the first cycle after the reset ends
    @(posedge prst_n);
    apb_write(32'h01C, 32'h0000_1003);
    wait_copied();
    check(cancel_count == cancels + 1, "no single withdrawal notice after the APB reset");
    @(posedge cclk);
    #1;
    table_req = 1'b0;
    pclk_wait(30);
    for (int unsigned addr = 0; addr < 32'h700; addr += 4) begin
      if (mapped(addr) && (addr != 32'h004)) apb_check(addr);
    end
    check_cclk_view();
    table_copy(1, 1'b1);
  endtask

  task automatic test_controller_reset();
    logic [31:0] data;
    bit          err;
    apb_write(32'h000, 32'h0000_0231);
    apb_write(32'h184, 32'h99);
    wait_copied();
    fork
      begin
        for (int unsigned i = 0; i < 20; i++) apb_write(32'h020 + 4 * (i % 5), $urandom());
      end
      begin
        #($urandom_range(30000, 5000));
        cresetn = 1'b0;
        #(4 * 2 * cclk_half + 1);
        cresetn = 1'b1;
        // Request in the first cycle after the reset ends
        @(posedge crst_n);
        table_copy(2, 1'b1, 1'b1);
      end
    join
    wait_copied();
    check_cclk_view();
    apb_check(32'h000);
    apb_check(32'h184);
  endtask

  // Waits until the cclk copies equal the registers, without relying on wake_o,
  // which stays low when pclk does not know that cclk lost its copy.
  task automatic wait_cclk_view();
    int unsigned waited = 0;
    while (waited < CopyTimeout && cfg != model_cfg()) begin
      @(posedge pclk);
      waited++;
    end
    wait_copied();
  endtask

  // Controller reset with no table request until the configuration is back,
  // as the sequencer asks for a table only once INIT_EN has reached it. Each
  // round makes exactly one request, so its sequence number equals that of
  // the request served before the reset.
  task automatic test_controller_reset_alone();
    apb_write(32'h000, 32'h0000_0031);
    apb_write(32'h100, 32'h0000_0123);
    wait_copied();
    check_cclk_view();
    for (int unsigned round = 0; round < 4; round++) begin
      #($urandom_range(20000, 2000));
      cresetn = 1'b0;
      #($urandom_range(100 * 2 * cclk_half, 2 * cclk_half));
      cresetn = 1'b1;
      @(posedge crst_n);
      check(cfg == model_cfg(1'b1), "control copy not at reset value after cclk reset");
      check(reset_watermarks(cfg), "WATERMARK or PAGE fields of the cclk copy not at reset value");
      wait_cclk_view();
      check_cclk_view();
      table_copy(round % NUM_SP, 1'b1);
    end
  endtask

  // The cclk copies must fall back to the reset values while presetn is still
  // low, so admission closes without waiting for pclk to come out of reset.
  task automatic test_apb_reset_closes_admission();
    int unsigned waited;
    apb_write(32'h000, 32'h0000_0031);
    apb_write(32'h014, 32'h4004_1020);
    apb_write(32'h104, 32'h0000_0077);
    wait_copied();
    check_cclk_view();
    check(cfg.admit_en, "ADMIT_EN did not reach cclk");
    #($urandom_range(9000, 1000));
    presetn = 1'b0;
    history_reset();
    waited = 0;
    while (waited < 8 && cfg != model_cfg(1'b1)) begin
      @(posedge cclk);
      waited++;
    end
    check(cfg == model_cfg(1'b1),
          "control copy not at reset value 8 cclk cycles into the APB reset");
    for (int unsigned p = 0; p < NumPorts; p++) begin
      check(port_cfg[p] == fy_regs_pkg::PORT_CFG_RESET, $sformatf(
            "copy of port %0d not at reset value in the APB reset", p));
    end
    repeat (200) begin
      @(posedge cclk);
      check(!cfg.admit_en, "ADMIT_EN high in cclk while presetn is low");
    end
    presetn = 1'b1;
    // No copy from before the reset may come back after the release. The
    // first copy after it carries the reset values.
    repeat (60) begin
      @(posedge cclk);
      check(cfg == model_cfg(1'b1),
            "control copy left its reset value in the first cycles after the APB reset");
      for (int unsigned p = 0; p < NumPorts; p++) begin
        check(port_cfg[p] == fy_regs_pkg::PORT_CFG_RESET, $sformatf(
              "copy of port %0d left its reset value in the first cycles after the APB reset", p));
      end
    end
    wait (prst_n);
    apb_write(32'h000, 32'h0000_0031);
    wait_copied();
    check_cclk_view();
  endtask

  // COUNTER SNAPSHOTS
  localparam int unsigned SnapshotTimeout = 400;  // pclk cycles

  task automatic read_counters(input int unsigned p, output port_stats_t value);
    logic        [31:0] word [7];
    bit                 err;
    int unsigned        base;
    base = 32'h100 + 32'h80 * p + 32'h20;
    for (int unsigned i = 0; i < 7; i++) begin
      apb_read(base + 4 * i, word[i], err);
      check(!err, $sformatf("counter read 0x%03x PSLVERR", base + 4 * i));
    end
    value.rd_bytes  = {word[1], word[0]};
    value.wr_bytes  = {word[3], word[2]};
    value.lat_sum   = word[4];
    value.lat_max   = word[5][15:0];
    value.lat_count = word[6];
    check(word[5][31:16] == 0, "LAT_MAX upper bits set");
  endtask

  // Starts a snapshot and waits for BUSY to fall, which it must within the timeout.
  task automatic snapshot(input bit clear, input bit at_edge = 1'b0);
    logic        [31:0] data;
    bit                 err;
    int unsigned        waited;
    if (at_edge) begin
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = 12'h040;
      pwdata  = {30'b0, clear, 1'b1};
      pstrb   = 4'hF;
      @(posedge pclk);
      #1;
      penable = 1'b1;
      @(posedge pclk);
      #1;
      psel    = 1'b0;
      penable = 1'b0;
    end else begin
      apb_write(32'h040, {30'b0, clear, 1'b1});
    end
    model[32'h040] = {30'b0, clear, 1'b0};
    apb_read(32'h040, data, err);
    check(data[31], "BUSY low right after a snapshot was started");
    check(data[1] == clear && !data[0], $sformatf("COUNTER_CTRL reads 0x%08x", data));
    waited = 0;
    do begin
      apb_read(32'h040, data, err);
      waited++;
    end while (data[31] && waited < SnapshotTimeout);
    check(!data[31], "BUSY never falls after a snapshot");
  endtask

  // A snapshot word must be the count of one cycle, between the two bounds.
  function automatic bit consistent(input int unsigned p, input port_stats_t value,
                                    input longint unsigned low, input longint unsigned high);
    longint unsigned n;
    n = value.lat_count;
    return (value == stats_of(p, n)) && (n >= low) && (n <= high);
  endfunction

  task automatic test_snapshot_quiet();
    port_stats_t value;
    int unsigned clears[NumPorts];
    stats_run = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      stats_preset[p] = $urandom_range(100000, 1);
      stats_preset_req[p] = 1'b1;
      wait (!stats_preset_req[p]);
    end
    pclk_wait(4);
    foreach (clears[p]) clears[p] = clear_count[p];
    snapshot(1'b0);
    for (int unsigned p = 0; p < NumPorts; p++) begin
      read_counters(p, value);
      check(value == stats_of(p, stats_n[p]), $sformatf("port %0d snapshot differs", p));
      check(clear_count[p] == clears[p], $sformatf("port %0d cleared without CLEAR", p));
      counter_model[p] = value;
    end
    // With CLEAR the captured value is the one of the clearing cycle.
    snapshot(1'b1);
    for (int unsigned p = 0; p < NumPorts; p++) begin
      read_counters(p, value);
      check(clear_count[p] == clears[p] + 1, $sformatf("port %0d not cleared once", p));
      check(value == clear_seen[p], $sformatf("port %0d snapshot is not the cleared value", p));
      check(stats_n[p] == 0, $sformatf("port %0d counters not cleared", p));
      counter_model[p] = value;
    end
    for (int unsigned addr = 32'h100; addr < 32'h300; addr += 4) begin
      if (mapped(addr)) apb_check(addr);
    end
    // Writes to the counter registers are ignored without an error.
    apb_write(32'h120, 32'hFFFF_FFFF);
    apb_check(32'h120);
    apb_check(32'h040);
  endtask

  task automatic test_snapshot_running();
    port_stats_t     value;
    longint unsigned low   [NumPorts];
    longint unsigned high  [NumPorts];
    int unsigned     clears[NumPorts];
    stats_run = 1'b1;
    for (int unsigned round = 0; round < 20; round++) begin
      bit clear;
      clear = $urandom_range(1);
      pclk_wait($urandom_range(30));
      foreach (low[p]) begin
        low[p] = stats_n[p];
        clears[p] = clear_count[p];
      end
      snapshot(clear);
      foreach (high[p]) high[p] = stats_n[p] + (clear ? 64'hFFFF_FFFF : 0);
      for (int unsigned p = 0; p < NumPorts; p++) begin
        read_counters(p, value);
        if (clear) begin
          check(clear_count[p] == clears[p] + 1, $sformatf("port %0d not cleared once", p));
          check(value == clear_seen[p], $sformatf(
                "port %0d snapshot is not the value at the clear", p));
        end else begin
          check(consistent(p, value, low[p], high[p]), $sformatf(
                "port %0d snapshot n %0d outside %0d to %0d or torn",
                p,
                value.lat_count,
                low[p],
                high[p]
                ));
        end
        counter_model[p] = value;
      end
    end
    stats_run = 1'b0;
  endtask

  // A port reset while a snapshot waits: BUSY must fall, and the port answers
  // with its counters or with zeros. The next snapshot starts in the first
  // pclk cycle after the port leaves reset.
  task automatic test_snapshot_port_reset();
    port_stats_t value;
    int unsigned victim;
    stats_run = 1'b1;
    for (int unsigned round = 0; round < 12; round++) begin
      victim = $urandom_range(NumPorts - 1);
      fork
        snapshot($urandom_range(1));
        begin
          #($urandom_range(60000, 1));
          aresetn[victim] = 1'b0;
          #($urandom_range(4 * aclk_half[victim], 1));
          aresetn[victim] = 1'b1;
        end
      join
      wait (arst_n[victim]);
      for (int unsigned p = 0; p < NumPorts; p++) begin
        read_counters(p, value);
        check(value == '0 || consistent(p, value, 0, 64'hFFFF_FFFF), $sformatf(
              "port %0d snapshot across a port reset neither zero nor whole", p));
        counter_model[p] = value;
      end
      pclk_wait($urandom_range(20));
      #1;
      aresetn[victim] = 1'b0;
      #($urandom_range(4 * aclk_half[victim], 1));
      aresetn[victim] = 1'b1;
      @(posedge arst_n[victim]);
      @(posedge pclk);
      #1;
      snapshot(1'b0, 1'b1);
      read_counters(victim, value);
      // The port still counts as in reset for the few pclk cycles its reset
      // takes to cross, so zeros are a valid answer here.
      check(value == '0 || consistent(victim, value, 0, 64'd100000), $sformatf(
            "port %0d snapshot in the first cycle after its reset wrong", victim));
      pclk_wait(20);
      snapshot(1'b0);
      read_counters(victim, value);
      check(consistent(victim, value, 1, 64'd100000), $sformatf(
            "port %0d snapshot after its reset wrong", victim));
      counter_model[victim] = value;
    end
    // A port held in reset answers with zeros.
    victim = $urandom_range(NumPorts - 1);
    #1;
    aresetn[victim] = 1'b0;
    pclk_wait(3);
    snapshot(1'b0);
    read_counters(victim, value);
    check(value == '0, "a port in reset did not answer with zeros");
    counter_model[victim] = value;
    aresetn[victim] = 1'b1;
    wait (arst_n[victim]);
    stats_run = 1'b0;
    // RT_LIMIT reaches the port again after its reset.
    wait_copied();
    check_cclk_view();
  endtask

  // An APB reset in the middle of a snapshot clears BUSY and the counter
  // registers, and a snapshot in the first cycle after it completes.
  task automatic test_snapshot_apb_reset();
    port_stats_t value;
    stats_run = 1'b1;
    apb_write(32'h040, 32'h0000_0001);
    #($urandom_range(30000, 1));
    presetn = 1'b0;
    history_reset();
    #(3 * 2 * pclk_half + 1);
    presetn = 1'b1;
    @(posedge prst_n);
    #1;
    snapshot(1'b0, 1'b1);
    for (int unsigned p = 0; p < NumPorts; p++) begin
      read_counters(p, value);
      check(consistent(p, value, 1, 64'hFFFF_FFFF), $sformatf(
            "port %0d snapshot after the APB reset wrong", p));
      counter_model[p] = value;
    end
    stats_run = 1'b0;
    wait_copied();
    check_cclk_view();
  endtask

  task automatic test_rt_limit_and_totals();
    for (int unsigned i = 0; i < 6; i++) begin
      apb_write(32'h03C, $urandom());
      if (i % 2 == 1) pclk_wait($urandom_range(200));
      else wait_copied();
      apb_check(32'h03C);
    end
    wait_copied();
    check_cclk_view();
    for (int unsigned i = 0; i < 4; i++) begin
      @(posedge cclk);
      #1;
      status.err_total_ch0 = $urandom();
      status.err_total_ch1 = $urandom();
      pclk_wait(40);
      apb_check(32'h044);
      apb_check(32'h048);
    end
    // Read-only words ignore writes.
    apb_write(32'h044, 32'h1234_5678);
    apb_check(32'h044);
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_fy_regs: ports %0d seed %0d RT_RESERVE_MIN %0d", NumPorts, seed, RtReserveMin);
    if (RtReserveMin != ReserveFloor) $fatal(1, "TB_RT_RESERVE_MIN must be 0 or 16");
    history_reset();
    #(10001);
    presetn = 1'b1;
    cresetn = 1'b1;
    aresetn = '1;
    wait (prst_n && crst_n && (&arst_n));
    pclk_wait(2);

    $display("%0t: test_reset_values", $time);
    test_reset_values();
    $display("%0t: test_unmapped", $time);
    test_unmapped();
    $display("%0t: test_random_access", $time);
    test_random_access();
    $display("%0t: test_write_bursts", $time);
    test_write_bursts();
    $display("%0t: test_command", $time);
    test_command();
    $display("%0t: test_range_checks", $time);
    test_range_checks();
    $display("%0t: test_watermark_rules", $time);
    test_watermark_rules();
    $display("%0t: test_boot_sp_rule", $time);
    test_boot_sp_rule();
    $display("%0t: test_tables", $time);
    test_tables();
    $display("%0t: test_interrupts", $time);
    test_interrupts();
    $display("%0t: test_status_busy", $time);
    test_status_busy();
    $display("%0t: test_rt_limit_and_totals", $time);
    test_rt_limit_and_totals();
    $display("%0t: test_snapshot_quiet", $time);
    test_snapshot_quiet();
    $display("%0t: test_snapshot_running", $time);
    test_snapshot_running();
    $display("%0t: test_snapshot_port_reset", $time);
    test_snapshot_port_reset();
    $display("%0t: test_wake_with_stopped_clock", $time);
    test_wake_with_stopped_clock();
    cclk_half = 3125;  // SP1 rate for the reset tests
    $display("%0t: test_apb_reset", $time);
    test_apb_reset();
    $display("%0t: test_controller_reset", $time);
    test_controller_reset();
    $display("%0t: test_controller_reset_alone", $time);
    test_controller_reset_alone();
    $display("%0t: test_apb_reset_closes_admission", $time);
    test_apb_reset_closes_admission();
    $display("%0t: test_snapshot_apb_reset", $time);
    test_snapshot_apb_reset();
    cclk_half = 6250;
    $display("%0t: test_random_access", $time);
    test_random_access();

    $display("tb_fy_regs: %0d checks, %0d errors, %0d control copies seen", checks, errors,
             cfg_changes);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // WATCHDOG
  initial begin
    #(64'd40_000_000_000);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
