// Clock generator handshake and the controller clock it produces.
interface fy_clk_if;

  logic cclk;  // from fy_tb_clkgen

  // REQUEST FROM THE CONTROLLER
  logic req;
  logic [1:0] sp;
  logic stop;
  logic wake;

  // CLOCK GENERATOR STATE
  logic ack;
  logic [1:0] cur_sp;  // rate cclk runs at now
  logic running;  // cclk toggling

endinterface
