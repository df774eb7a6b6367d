// Single-clock RAM with one write port and one synchronous read port.
//
// Write-first: a read of the address written in the same cycle returns the new
// word. rdata_o changes only in the cycle after re_i and holds otherwise.
module fy_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o
);

  `include "fy_assert.svh"

  logic collide;

  assign collide = we_i && (waddr_i == raddr_i);

`ifdef FY_ASAP7_MACROS

  // MACRO SELECTION
  localparam int unsigned MacroDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Tiles = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned TiledWidth = Tiles * MacroWidth;

  if (DEPTH > 128) begin : g_depth_check
    $error("fy_ram_1r1w: DEPTH above 128 has no ASAP7 register file macro");
  end

  logic [MacroAddrWidth-1:0] macro_waddr;
  logic [MacroAddrWidth-1:0] macro_raddr;
  logic [    TiledWidth-1:0] macro_wdata;
  logic [    TiledWidth-1:0] macro_rdata;

  assign macro_waddr = MacroAddrWidth'(waddr_i);
  assign macro_raddr = MacroAddrWidth'(raddr_i);
  assign macro_wdata = TiledWidth'(wdata_i);

  // MACRO TILES
  for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
    if (MacroDepth == 32) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .wen_in   (we_i),
          .raddr_in (macro_raddr),
          .waddr_in (macro_waddr),
          .wdata_in (macro_wdata[tile*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}}),
          .rdata_out(macro_rdata[tile*MacroWidth+:MacroWidth])
      );
    end else if (MacroDepth == 64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .wen_in   (we_i),
          .raddr_in (macro_raddr),
          .waddr_in (macro_waddr),
          .wdata_in (macro_wdata[tile*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}}),
          .rdata_out(macro_rdata[tile*MacroWidth+:MacroWidth])
      );
    end else begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .wen_in   (we_i),
          .raddr_in (macro_raddr),
          .waddr_in (macro_waddr),
          .wdata_in (macro_wdata[tile*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}}),
          .rdata_out(macro_rdata[tile*MacroWidth+:MacroWidth])
      );
    end
  end

  // OUTPUT HOLD AND BYPASS
  // The macro leaves read-during-write undefined and its output is not held
  // without a read, so a colliding write and the last read word are kept here.
  // The select has no reset because it only chooses data before the first read.
  logic             use_macro_q;
  logic [WIDTH-1:0] hold_q;

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      use_macro_q <= !collide;
      if (collide) begin
        hold_q <= wdata_i;
      end
    end else if (use_macro_q) begin
      use_macro_q <= 1'b0;
      hold_q      <= macro_rdata[WIDTH-1:0];
    end
  end

  assign rdata_o = use_macro_q ? macro_rdata[WIDTH-1:0] : hold_q;

`else

  // STORAGE
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= collide ? wdata_i : mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

`endif

  // ASSERTIONS
  // The RAM has no reset, so these run from time zero.
  `FY_ASSERT_KNOWN(a_we_known, we_i, clk_i, 1'b1)
  `FY_ASSERT_KNOWN(a_re_known, re_i, clk_i, 1'b1)
  `FY_ASSERT(a_waddr_range, we_i |-> 32'(waddr_i) < DEPTH, clk_i, 1'b1)
  `FY_ASSERT(a_raddr_range, re_i |-> 32'(raddr_i) < DEPTH, clk_i, 1'b1)
  `FY_ASSERT(a_write_first, re_i && collide |=> rdata_o == $past(wdata_i), clk_i, 1'b1)
  `FY_ASSERT(a_read_hold, !re_i |=> $stable(rdata_o), clk_i, 1'b1)

endmodule
