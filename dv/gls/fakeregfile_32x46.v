// Simulation model of the ASAP7 fakeregfile_32x46 register file macro.
module fakeregfile_32x46 (
    input             rclk,
    input             wclk,
    input             ren_in,
    input             wen_in,
    input      [ 4:0] raddr_in,
    input      [ 4:0] waddr_in,
    input      [45:0] wdata_in,
    input      [45:0] wmask_in,
    output reg [45:0] rdata_out
);

  localparam DEPTH = 32;
  localparam WIDTH = 46;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // WRITE
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ
  // A read of the word written on the same edge returns X, because the macro
  // leaves it undefined. Words are never preset, so a read before the first
  // write is X in Icarus and random in Verilator.
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= {WIDTH{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
