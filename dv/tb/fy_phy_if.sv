// PHY command and data signals of one channel, seen from the device side.
interface fy_phy_if (
    input logic clk
);
  import fy_pkg::*;

  // COMMANDS AND WRITE DATA FROM THE CONTROLLER
  phy_cmd_t [1:0] cmd;  // [0] row slot, [1] column slot
  logic wr_valid;
  logic [255:0] wr_data;
  logic [31:0] wr_strb;

  // READ DATA TO THE CONTROLLER
  logic rd_valid;
  logic [255:0] rd_data;
  logic rd_err;

  // PHY HANDSHAKE
  logic req;
  phy_req_e req_type;
  logic [1:0] req_sp;
  logic ack;

endinterface
