// Behavioural LPDDR5-class device and PHY for the controller testbench.
package fy_dev_pkg;
  timeunit 1ps; timeprecision 100fs;
  import fy_pkg::*;

  `include "fy_dev_cfg.svh"
  `include "fy_device.svh"
  `include "fy_phy_model.svh"

endpackage
