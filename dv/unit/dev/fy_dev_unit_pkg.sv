// Directed checks of the device model, its PHY and the clock generator.
package fy_dev_unit_pkg;
  timeunit 1ps; timeprecision 100fs;
  import fy_pkg::*;
  import fy_dev_pkg::*;

  `include "fy_dev_unit_driver.svh"
  `include "fy_dev_unit_test.svh"

endpackage
