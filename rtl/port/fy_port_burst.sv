// Burst walker: one beat address per cycle, with its byte lanes and region check.
module fy_port_burst
  import fy_pkg::*;
  import fy_port_pkg::*;
#(
    parameter bit WRITE = 1'b0  // check write permission instead of read
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  region_t    [ NUM_REGIONS-1:0] region_i,
    input  logic                          cmd_valid_i,
    output logic                          cmd_ready_o,
    input  burst_cmd_t                    cmd_i,
    output logic                          beat_valid_o,
    input  logic                          beat_ready_i,
    output logic       [BURST_ADDR_W-1:0] beat_baddr_o,
    output logic       [  AXI_STRB_W-1:0] beat_lanes_o,
    output logic                          beat_first_o,
    output logic                          beat_last_o,
    output logic                          beat_pass_o
);

  `include "fy_assert.svh"

  // BURST STATE
  logic                           busy_q;
  logic                           first_q;
  logic       [   AXI_ADDR_W-1:0] addr_q;
  logic       [    AXI_LEN_W-1:0] left_q;  // beats after this one
  logic       [   AXI_SIZE_W-1:0] size_q;
  axi_burst_e                     burst_q;
  logic       [PAGE_OFFSET_W-1:0] wrap_mask_q;

  logic                           load;
  logic                           beat_done;

  assign beat_valid_o = busy_q;
  assign beat_last_o  = left_q == '0;
  assign beat_first_o = first_q;
  assign beat_baddr_o = addr_q[AXI_ADDR_W-1:BURST_OFFSET_W];
  assign beat_done    = busy_q && beat_ready_i;
  assign cmd_ready_o  = !busy_q || (beat_done && beat_last_o);
  assign load         = cmd_valid_i && cmd_ready_o;

  // NEXT BEAT ADDRESS
  // Bursts stay inside one 4 KB page, so only the page offset is stepped.
  logic [PAGE_OFFSET_W-1:0] size_mask;
  logic [PAGE_OFFSET_W-1:0] aligned;
  logic [PAGE_OFFSET_W-1:0] incremented;
  logic [PAGE_OFFSET_W-1:0] next_offset;

  assign size_mask   = ~({PAGE_OFFSET_W{1'b1}} << size_q);
  assign aligned     = addr_q[PAGE_OFFSET_W-1:0] & ~size_mask;
  assign incremented = aligned + (PAGE_OFFSET_W'(1) << size_q);

  always_comb begin
    unique case (burst_q)
      BURST_FIXED: next_offset = addr_q[PAGE_OFFSET_W-1:0];
      BURST_WRAP:  next_offset = (aligned & ~wrap_mask_q) | (incremented & wrap_mask_q);
      default:     next_offset = incremented;
    endcase
  end

  // BYTE LANES
  logic [BURST_OFFSET_W-1:0] low_lane;
  logic [BURST_OFFSET_W-1:0] high_lane;

  assign low_lane = addr_q[BURST_OFFSET_W-1:0];
  assign high_lane = aligned[BURST_OFFSET_W-1:0] | size_mask[BURST_OFFSET_W-1:0];
  assign beat_lanes_o = ({AXI_STRB_W{1'b1}} << low_lane) & ({AXI_STRB_W{1'b1}} >> ~high_lane);

  // REGION CHECK
  logic [REGION_PAGE_W-1:0] page;
  logic [  NUM_REGIONS-1:0] region_hit;

  assign page = addr_q[AXI_ADDR_W-1:PAGE_OFFSET_W];

  for (genvar n = 0; n < NUM_REGIONS; n++) begin : g_region
    assign region_hit[n] = region_i[n].enable && (WRITE ? region_i[n].write_ok : region_i[n].read_ok)
        && (page >= region_i[n].base) && (page <= region_i[n].limit);
  end

  assign beat_pass_o = |region_hit;

  // STATE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      first_q     <= 1'b0;
      addr_q      <= '0;
      left_q      <= '0;
      size_q      <= '0;
      burst_q     <= BURST_INCR;
      wrap_mask_q <= '0;
    end else if (load) begin
      busy_q <= 1'b1;
      first_q <= 1'b1;
      addr_q <= cmd_i.addr;
      left_q <= cmd_i.len;
      size_q <= cmd_i.size;
      burst_q <= cmd_i.burst;
      wrap_mask_q <= (PAGE_OFFSET_W'(cmd_i.len) << cmd_i.size)
          | ~({PAGE_OFFSET_W{1'b1}} << cmd_i.size);
    end else if (beat_done) begin
      if (beat_last_o) begin
        busy_q <= 1'b0;
      end
      first_q                   <= 1'b0;
      addr_q[PAGE_OFFSET_W-1:0] <= next_offset;
      left_q                    <= left_q - AXI_LEN_W'(1);
    end
  end

  // ASSERTIONS
  `FY_ASSERT(a_size_fits, load |-> cmd_i.size <= AXI_SIZE_W'(BURST_OFFSET_W), clk_i, rst_ni)
  `FY_ASSERT(a_burst_known_type, load |-> cmd_i.burst != axi_burst_e'(2'd3), clk_i, rst_ni)
  `FY_ASSERT(a_wrap_length,
             load && cmd_i.burst == BURST_WRAP |-> cmd_i.len inside {8'd1, 8'd3, 8'd7, 8'd15},
             clk_i, rst_ni)
  `FY_ASSERT(a_lanes_nonzero, busy_q |-> beat_lanes_o != '0, clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_beat_valid_known, beat_valid_o, clk_i, rst_ni)

  // COVER POINTS
  `FY_COVER(c_region_fail_mid_burst, busy_q && !first_q && !beat_pass_o, clk_i, rst_ni)

endmodule
