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

  // CLOCK STOP SETTINGS
  // Each stop request draws its acknowledge delay and then its stop delay
  // from these ranges, and equal bounds fix the value.
  int unsigned stop_ack_min_ns = 20;  // request to acknowledge
  int unsigned stop_ack_max_ns = 200;
  int unsigned stop_delay_min_ns = 1;  // acknowledge to the stop point
  int unsigned stop_delay_max_ns = 30;

  // LAST STOP REQUEST
  int unsigned stop_ack_ns = 0;
  int unsigned stop_delay_ns = 0;
  realtime stop_point = 0;  // cclk held from here when wake_o was low

endinterface
