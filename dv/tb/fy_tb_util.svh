// ERROR ACCOUNTING
class fy_tb_log;
  static int unsigned errors = 0;
  static string first_error = "";
  static int unsigned max_prints = 40;

  static function void error(string source, string message);
    if (errors == 0) first_error = {source, ": ", message};
    errors++;
    if (errors <= max_prints) $display("%0t FY_ERROR %s: %s", $time, source, message);
    else if (errors == max_prints + 1) $display("%0t FY_ERROR further errors not printed", $time);
  endfunction

  static function void info(string source, string message);
    $display("%0t %s: %s", $time, source, message);
  endfunction
endclass

// AXI BEAT ADDRESSES
function automatic logic [AXI_ADDR_W-1:0] fy_beat_addr(
    input logic [AXI_ADDR_W-1:0] addr, input logic [AXI_SIZE_W-1:0] size,
    input logic [AXI_LEN_W-1:0] len, input logic [1:0] burst, input int beat);
  logic [AXI_ADDR_W-1:0] bytes;
  logic [AXI_ADDR_W-1:0] aligned;
  logic [AXI_ADDR_W-1:0] wrap_bytes;
  logic [AXI_ADDR_W-1:0] lower;
  logic [AXI_ADDR_W-1:0] next;
  bytes   = 32'd1 << size;
  aligned = addr & ~(bytes - 1);
  if (beat == 0 || burst == BURST_FIXED) return addr;
  next = aligned + bytes * beat;
  if (burst == BURST_WRAP) begin
    wrap_bytes = bytes * (32'(len) + 1);
    lower = addr & ~(wrap_bytes - 1);
    next = lower + ((aligned - lower + bytes * beat) % wrap_bytes);
  end
  return next;
endfunction

// Byte lanes of one beat within the 256-bit bus.
function automatic logic [AXI_STRB_W-1:0] fy_beat_lanes(input logic [AXI_ADDR_W-1:0] beat_addr,
                                                        input logic [AXI_SIZE_W-1:0] size);
  logic [AXI_STRB_W-1:0] lanes;
  int first;
  int last;
  first = int'(beat_addr[4:0]);
  last  = (int'(beat_addr[4:0]) & ~((1 << size) - 1)) + (1 << size) - 1;
  lanes = '0;
  for (int k = first; k <= last; k++) lanes[k] = 1'b1;
  return lanes;
endfunction

function automatic int unsigned fy_urand_range(int unsigned low, int unsigned high);
  if (high <= low) return low;
  return low + ($urandom % (high - low + 1));
endfunction

function automatic logic [AXI_DATA_W-1:0] fy_random_data();
  logic [AXI_DATA_W-1:0] value;
  for (int k = 0; k < AXI_DATA_W / 32; k++) value[k*32+:32] = $urandom;
  return value;
endfunction
