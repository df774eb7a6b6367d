// One AXI4 burst with its payload and the results seen on the port.
class fy_axi_txn;
  static longint unsigned next_serial = 0;

  longint unsigned serial;
  int port;
  bit write;
  logic [AXI_ID_W-1:0] id;
  logic [AXI_ADDR_W-1:0] addr;
  logic [AXI_LEN_W-1:0] len;
  logic [AXI_SIZE_W-1:0] size;
  logic [1:0] burst;
  logic [AXI_USER_W-1:0] user;

  logic [AXI_DATA_W-1:0] wdata[$];
  logic [AXI_STRB_W-1:0] wstrb[$];

  // RESULTS
  logic [AXI_DATA_W-1:0] rdata[$];
  logic [1:0] rresp[$];
  logic [1:0] bresp;
  time t_addr;  // address handshake
  time t_done;  // last R beat or B handshake
  time t_beat[$];  // R or W handshake per beat
  bit addr_done;
  bit done;
  bit aborted;  // dropped by a reset of its port
  bit ctrl_reset_hit;  // outstanding at a controller reset
  int w_sent;  // W beats handshaken
  int r_seen;  // R beats received
  longint unsigned seq;  // address handshake order within the port

  function new();
    serial = next_serial++;
    size   = 3'd5;
    burst  = BURST_INCR;
    user   = '0;
  endfunction

  function int beats();
    return int'(len) + 1;
  endfunction

  function logic [AXI_ADDR_W-1:0] beat_addr(int beat);
    return fy_beat_addr(addr, size, len, burst, beat);
  endfunction

  // Full-lane random payload; callers may narrow the strobes afterwards.
  function void fill_payload(int strobe_mode = 0);
    logic [AXI_STRB_W-1:0] lanes;
    wdata.delete();
    wstrb.delete();
    for (int beat = 0; beat < beats(); beat++) begin
      lanes = fy_beat_lanes(beat_addr(beat), size);
      wdata.push_back(fy_random_data());
      case (strobe_mode)
        0: wstrb.push_back(lanes);
        1: wstrb.push_back(lanes & AXI_STRB_W'($urandom));
        default: wstrb.push_back(AXI_STRB_W'($urandom));
      endcase
    end
  endfunction

  function string describe();
    return $sformatf(
        "%s p%0d id=%0h addr=%08h len=%0d size=%0d burst=%0d #%0d",
        write ? "W" : "R",
        port,
        id,
        addr,
        len,
        size,
        burst,
        serial
    );
  endfunction

  // Legal random burst starting in [base, base + span), kept inside one 4 KB page
  // and, for INCR, inside the span.
  static function fy_axi_txn random_burst(int port, bit write, logic [AXI_ADDR_W-1:0] base,
                                          int unsigned span, int max_beats = 16,
                                          int strobe_mode = 1);
    fy_axi_txn txn;
    int unsigned kind;
    int unsigned bytes;
    int unsigned beats;
    int unsigned room;
    logic [AXI_ADDR_W-1:0] start;
    txn = new();
    txn.port = port;
    txn.write = write;
    txn.id = AXI_ID_W'($urandom % 8);
    txn.size = AXI_SIZE_W'(($urandom % 4 == 0) ? $urandom % 5 : 5);
    bytes = 1 << txn.size;
    kind = $urandom % 8;
    txn.burst = (kind == 0) ? BURST_FIXED : (kind == 1) ? BURST_WRAP : BURST_INCR;
    case (txn.burst)
      BURST_WRAP:  beats = 2 << ($urandom % 4);
      BURST_FIXED: beats = fy_urand_range(1, 4);
      default: begin
        // One INCR in twenty is long, up to the 4 KB page it starts in
        if ($urandom % 20 == 0) beats = fy_urand_range(max_beats, 8 * max_beats);
        else beats = fy_urand_range(1, max_beats);
      end
    endcase
    if (beats > 256) beats = 256;
    start = base + 32'($urandom % span);
    if (txn.burst == BURST_WRAP || $urandom % 2 == 0) start = start & ~(32'(bytes) - 1);
    if (txn.burst == BURST_INCR) begin
      room = 4096 - (int'(start[11:0]) & ~(int'(bytes) - 1));
      if (beats * bytes > room) beats = room / bytes;
      room = int'((base + span) - (start & ~(32'(bytes) - 1)));
      if (beats * bytes > room) beats = (room + bytes - 1) / bytes;
      if (beats == 0) beats = 1;
    end
    txn.addr = start;
    txn.len  = AXI_LEN_W'(beats - 1);
    if (write) txn.fill_payload(strobe_mode);
    return txn;
  endfunction
endclass
