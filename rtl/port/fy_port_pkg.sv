// Types passed between the blocks of one AXI port.
package fy_port_pkg;

  import fy_pkg::*;

  // SIZES
  // The depths and MAX_READS and ROB_BANK_SLOTS of fy_pkg are the defaults
  // of the fy_port parameters, which every size-dependent width follows.
  localparam int unsigned WRITE_PTR_W = $clog2(MAX_WRITES);
  localparam int unsigned BEAT_COUNT_W = AXI_LEN_W + 1;
  localparam int unsigned CMD_FIFO_DEPTH = 16;  // AR, AW and B crossings
  localparam int unsigned DATA_FIFO_DEPTH = 8;  // W and R crossings
  localparam int unsigned READ_FIFO_DEPTH = 16;
  localparam int unsigned WRITE_FIFO_DEPTH = 2;
  localparam int unsigned ROB_WINDOW = 4;
  localparam int unsigned PAGE_OFFSET_W = 12;

  // RESET HANDSHAKE
  localparam int unsigned LINK_SYNC_STAGES = 2;
  // A response pushed in the edge where the controller reset asserts can be
  // torn, so its pointer crosses with one stage more than the reset notice
  // and the front has stopped taking responses before it can see the beat.
  // That costs one aclk cycle of response latency, where stopping the front
  // first would mean holding the back end out of the controller reset.
  localparam int unsigned RESPONSE_SYNC_STAGES = LINK_SYNC_STAGES + 1;

  // Bit 1 is the request, bit 0 holds the crossing sides of its half in
  // reset. Every step changes one bit.
  typedef enum logic [1:0] {
    LINK_OPEN  = 2'b00,
    LINK_STOP  = 2'b10,
    LINK_DOWN  = 2'b11,
    LINK_LEAVE = 2'b01
  } link_state_e;

  // CLOCK CROSSINGS
  // The AR and R crossings also carry the read tag, whose width follows
  // MAX_READS, so their words are declared in fy_port.
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } port_w_t;

  // BURST WALKER COMMAND
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [AXI_SIZE_W-1:0] size;
    axi_burst_e            burst;
  } burst_cmd_t;

  // SPLIT REQUESTS
  typedef struct packed {
    logic [AXI_ID_W-1:0]     id;
    logic                    last;      // last beat of its burst
    logic                    err;       // some beat of the burst failed its region
    logic                    drop;      // this beat failed its region
    logic [BURST_ADDR_W-1:0] baddr;
    logic [DEADLINE_W-1:0]   deadline;
    logic [AXI_STRB_W-1:0]   strb;
    logic [AXI_DATA_W-1:0]   data;
  } write_req_t;

endpackage
