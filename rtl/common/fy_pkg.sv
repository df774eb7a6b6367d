// Types, constants and address decode shared by every unit of the controller.
package fy_pkg;

  // AXI
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_USER_W = 8;

  // PORTS AND CHANNELS
  localparam int unsigned MAX_PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned NUM_CHANNELS = 2;
  localparam int unsigned MAX_READS = 64;  // outstanding AR per port
  localparam int unsigned MAX_WRITES = 32;  // outstanding AW per port
  localparam int unsigned NUM_REGIONS = 8;
  localparam int unsigned REGION_PAGE_W = 20;  // 4 KB pages

  // DRAM GEOMETRY
  localparam int unsigned BURST_BYTES = 32;
  localparam int unsigned BURST_OFFSET_W = 5;
  localparam int unsigned BURST_ADDR_W = AXI_ADDR_W - BURST_OFFSET_W;
  localparam int unsigned ROW_W = 16;
  localparam int unsigned COL_W = 6;
  localparam int unsigned BG_W = 2;
  localparam int unsigned BA_W = 2;
  localparam int unsigned BANK_W = BG_W + BA_W;
  localparam int unsigned NUM_BANKS = 16;
  localparam int unsigned MR_ADDR_W = 8;
  localparam int unsigned MR_DATA_W = 8;

  // QUEUE AND READ RETURN
  localparam int unsigned QUEUE_DEPTH = 48;
  localparam int unsigned QUEUE_IDX_W = 6;
  localparam int unsigned ROB_BANK_SLOTS = 64;  // per channel bank of a port
  localparam int unsigned ROB_SLOT_W = 6;
  localparam int unsigned DEADLINE_W = 8;  // 16-cycle units
  localparam int unsigned DEADLINE_TICK = 16;

  // SET POINTS AND TABLES
  localparam int unsigned NUM_SP = 3;
  localparam int unsigned SP_W = 2;
  localparam int unsigned TIMER_W = 8;
  localparam int unsigned REFI_W = 12;
  localparam int unsigned MRW_ENTRIES = 8;
  localparam int unsigned MRW_IDX_W = 3;
  localparam int unsigned REF_CREDIT_MAX = 8;  // postponed or pulled in

  // PHY DATA OFFSET
  // Write data is presented this many cycles after the WR command cycle.
  localparam int unsigned PHY_WDATA_DELAY = 1;

  // ENUMS
  typedef enum logic [SP_W-1:0] {
    SP0 = 2'd0,  // 5120 MT/s, 320 MHz
    SP1 = 2'd1,  // 2560 MT/s, 160 MHz
    SP2 = 2'd2   // 1280 MT/s, 80 MHz
  } sp_e;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2
  } axi_burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  typedef enum logic [3:0] {
    CMD_NOP   = 4'd0,
    CMD_ACT   = 4'd1,
    CMD_RD    = 4'd2,
    CMD_WR    = 4'd3,
    CMD_PRE   = 4'd4,
    CMD_PREAB = 4'd5,
    CMD_REFPB = 4'd6,
    CMD_REFAB = 4'd7,
    CMD_MRW   = 4'd8,
    CMD_PDE   = 4'd9,
    CMD_PDX   = 4'd10,
    CMD_SRE   = 4'd11,
    CMD_SRX   = 4'd12
  } phy_cmd_e;

  typedef enum logic {
    PHY_REQ_INIT = 1'b0,
    PHY_REQ_FREQ = 1'b1
  } phy_req_e;

  // AXI CHANNELS
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [AXI_SIZE_W-1:0] size;
    axi_burst_e            burst;
  } axi_aw_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [AXI_SIZE_W-1:0] size;
    axi_burst_e            burst;
    logic [AXI_USER_W-1:0] user;   // deadline on the real-time port
  } axi_ar_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    axi_resp_e             resp;
    logic                  last;
  } axi_r_t;

  // DRAM ADDRESS
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [BA_W-1:0]  bank;
    logic [BG_W-1:0]  bg;
    logic [COL_W-1:0] col;
  } dram_addr_t;

  // MEMORY REQUEST (port to fy_qos to fy_mapq)
  typedef struct packed {
    logic                    write;
    logic [PORT_W-1:0]       port;
    logic [BURST_ADDR_W-1:0] baddr;     // byte address bits [31:5]
    logic [ROB_SLOT_W-1:0]   slot;      // ROB slot in this channel's bank, reads
    logic [DEADLINE_W-1:0]   deadline;  // zero is none
    logic [AXI_STRB_W-1:0]   strb;      // writes
    logic [AXI_DATA_W-1:0]   data;      // writes
  } mem_req_t;

  // QUEUE ENTRY STATE (fy_mapq to fy_sched and fy_rdret)
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic                  issued;    // read sent, data not yet good
    logic                  eligible;  // dependency vector empty
    logic                  urgent;
    logic                  forcing;   // urgent enough to close another entry's row
    logic                  retried;   // read failed once
    logic [PORT_W-1:0]     port;
    logic [ROB_SLOT_W-1:0] slot;
    logic [BG_W-1:0]       bg;
    logic [BA_W-1:0]       bank;
    logic [ROW_W-1:0]      row;
    logic [COL_W-1:0]      col;
    logic [NUM_BANKS-1:0]  bank_oh;   // one-hot of bank_index(bg, bank)
    logic                  row_hit;   // bank open on this row
  } queue_entry_t;

  // READ RETURN (fy_rdret to the port ROBs)
  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [ROB_SLOT_W-1:0] slot;
    logic                  err;
    logic [AXI_DATA_W-1:0] data;
  } rob_wr_t;

  // PHY COMMAND SLOT
  typedef struct packed {
    phy_cmd_e             cmd;
    logic [BG_W-1:0]      bg;
    logic [BA_W-1:0]      bank;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic [MR_ADDR_W-1:0] mr_addr;
    logic [MR_DATA_W-1:0] mr_data;
  } phy_cmd_t;

  // ROW COMMAND BROADCAST (fy_sched to fy_mapq, registered)
  typedef struct packed {
    logic                 valid;
    phy_cmd_e             cmd;      // ACT, PRE, PREAB, REFPB, REFAB or another row-slot command
    logic [NUM_BANKS-1:0] bank_oh;  // all ones for PREAB and REFAB
    logic [ROW_W-1:0]     row;      // ACT only
  } row_cmd_t;

  // TIMING TABLE (controller cycles of its set point)
  typedef struct packed {
    logic [TIMER_W-1:0] t_rcd;
    logic [TIMER_W-1:0] t_rp;
    logic [TIMER_W-1:0] t_ras;
    logic [TIMER_W-1:0] t_rtp;
    logic [TIMER_W-1:0] t_wr;
    logic [TIMER_W-1:0] t_rrd;
    logic [TIMER_W-1:0] t_faw;
    logic [TIMER_W-1:0] t_ccd_s;
    logic [TIMER_W-1:0] t_ccd_l;
    logic [TIMER_W-1:0] t_wtr;
    logic [TIMER_W-1:0] t_rtw;
    logic [TIMER_W-1:0] t_rfcpb;
    logic [TIMER_W-1:0] t_rfcab;
    logic [TIMER_W-1:0] t_pbr2pbr;
    logic [TIMER_W-1:0] t_mrw;
    logic [TIMER_W-1:0] t_mrd;
    logic [TIMER_W-1:0] t_xp;
    logic [TIMER_W-1:0] t_cke;
    logic [TIMER_W-1:0] t_xsr;
    logic [TIMER_W-1:0] t_sr;
    logic [REFI_W-1:0]  t_refipb;
  } timing_t;

  // MODE-REGISTER WRITE TABLE
  typedef struct packed {
    logic                 valid;
    logic                 after;  // run after the clock change
    logic [MR_ADDR_W-1:0] addr;
    logic [MR_DATA_W-1:0] data;
    logic [TIMER_W-1:0]   delay;  // extra cycles after the command
  } mrw_entry_t;

  typedef mrw_entry_t [MRW_ENTRIES-1:0] mrw_table_t;

  // RUN-TIME CONFIGURATION (pclk registers, whole copy in cclk)
  typedef struct packed {
    logic                     enable;
    logic                     read_ok;
    logic                     write_ok;
    logic [REGION_PAGE_W-1:0] base;      // first 4 KB page
    logic [REGION_PAGE_W-1:0] limit;     // last 4 KB page, inclusive
  } region_t;

  typedef struct packed {
    region_t [NUM_REGIONS-1:0] region;
    logic [DEADLINE_W-1:0]     deadline;      // general ports, zero is none
    logic [15:0]               rate;          // tokens per cycle, 8.8 fixed point
    logic [15:0]               burst;         // bucket depth in tokens
    logic [7:0]                weight;
    logic [15:0]               starve_bound;  // cycles
    logic [5:0]                hit_cap;       // row-hit streak cap
  } port_cfg_t;

  typedef struct packed {
    logic init_en;  // initialization may start
    logic admit_en;  // admission open
    logic hash_en;
    logic drain_mode;  // switch drains instead of holding
    logic auto_step_down;
    logic refresh_en;
    logic [QUEUE_IDX_W-1:0] wr_high;  // write-drain watermarks
    logic [QUEUE_IDX_W-1:0] wr_low;
    logic [QUEUE_IDX_W-1:0] drain_min;  // writes before urgent reads may end a drain
    logic [7:0] drain_cycles;  // cycles before urgent reads end a drain
    logic [DEADLINE_W-1:0] urgent_thresh;  // 16-cycle units
    logic [15:0] queue_wait_bound;  // cycles a queued read may wait
    logic [7:0] idle_close;  // cycles before an idle row closes, zero never
    logic [QUEUE_IDX_W-1:0] rt_reserve;  // queue entries kept for the real-time port
    logic [23:0] err_window;  // cycles
    logic [15:0] err_thresh;
    logic [15:0] pd_idle;  // cycles before power-down, zero never
    logic [23:0] sr_idle;  // cycles before self-refresh, zero never
    logic [7:0] rt_watermark;  // prefetch watermark
    logic [15:0] rt_timeout;  // watermark wait limit, cycles
    logic [4:0] ref_settle;  // settle level cap of a switch or SRE, two's complement
    logic [SP_W-1:0] boot_sp;
  } ctrl_cfg_t;

  // PORT COUNTERS AND PORT-CLOCK CONFIGURATION (aclk)
  localparam int unsigned RT_LIMIT_W = 9;

  typedef struct packed {
    logic [63:0] rd_bytes;
    logic [63:0] wr_bytes;
    logic [31:0] lat_sum;
    logic [15:0] lat_max;
    logic [31:0] lat_count;
  } port_stats_t;

  typedef struct packed {
    logic [RT_LIMIT_W-1:0] rt_limit;  // beats accepted and not yet returned
  } port_acfg_t;

  // SOFTWARE COMMANDS TO THE SEQUENCER
  typedef enum logic [1:0] {
    SW_NONE     = 2'd0,
    SW_SWITCH   = 2'd1,
    SW_SR_ENTER = 2'd2,
    SW_SR_EXIT  = 2'd3
  } sw_op_e;

  typedef struct packed {
    sw_op_e          op;
    logic [SP_W-1:0] sp;
  } sw_cmd_t;

  // CONTROLLER STATUS (cclk to pclk)
  typedef struct packed {
    logic [SP_W-1:0]         cur_sp;
    logic                    init_done;
    logic                    switch_busy;
    logic                    self_refresh;
    logic [NUM_CHANNELS-1:0] power_down;
    logic                    wm_timeout;      // last switch ended its watermark wait on timeout
    logic                    err_at_floor;    // step-down wanted at SP2
    logic                    switch_refused;  // last switch refused, waits past the settle bound
    logic [15:0]             err_count_ch0;   // errors in the current window
    logic [15:0]             err_count_ch1;
    logic [31:0]             err_total_ch0;   // errors since controller reset
    logic [31:0]             err_total_ch1;
  } ctrl_status_t;

  // EVENT PULSES (cclk, counted into interrupt status)
  typedef struct packed {
    logic switch_done;
    logic step_down;       // error threshold exceeded
    logic init_done;
    logic sw_cmd_refused;
    logic switch_refused;  // switch or step-down refused at its table copy
  } ctrl_event_t;

  // ADDRESS DECODE
  function automatic logic addr_channel(input logic [BURST_ADDR_W-1:0] baddr);
    return baddr[3];
  endfunction

  function automatic dram_addr_t addr_decode(input logic [BURST_ADDR_W-1:0] baddr,
                                             input logic hash_en);
    dram_addr_t decoded;
    decoded.col  = {baddr[8:4], baddr[0]};
    decoded.bg   = baddr[2:1];
    decoded.bank = baddr[10:9];
    decoded.row  = baddr[26:11];
    if (hash_en) begin
      decoded.bank ^= decoded.row[1:0] ^ decoded.row[5:4] ^ decoded.row[9:8] ^ decoded.row[13:12];
      decoded.bg ^= decoded.row[3:2] ^ decoded.row[7:6] ^ decoded.row[11:10] ^ decoded.row[15:14];
    end
    return decoded;
  endfunction

  function automatic logic [BANK_W-1:0] bank_index(input logic [BG_W-1:0] bg,
                                                   input logic [BA_W-1:0] bank);
    return {bg, bank};
  endfunction

endpackage
