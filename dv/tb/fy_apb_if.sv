// APB4 requester side of the testbench.
interface fy_apb_if (
    input logic pclk
);

  logic        presetn;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  realtime     pclk_half = 5000ps;  // read by the clock source of tb_top

  // COMPLETION SEEN AT THE LAST EDGE
  logic        done_q;
  logic [31:0] rdata_q;
  logic        slverr_q;

  always @(posedge pclk) begin
    done_q   <= presetn && psel && penable && pready;
    rdata_q  <= prdata;
    slverr_q <= pslverr;
  end

endinterface
