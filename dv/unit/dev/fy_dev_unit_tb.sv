// Self-test of the device model, the PHY model and the clock generator.
module fy_dev_unit_tb;
  timeunit 1ps; timeprecision 100fs;
  import fy_pkg::*;
  import fy_dev_pkg::*;
  import fy_dev_unit_pkg::*;

  localparam realtime WatchdogTime = 5ms;
  localparam realtime FastHalfPeriod = 1562.5ps;

  // CHANNEL ON THE CLOCK GENERATOR
  // The bench drives the request itself from time 0, so the generator
  // answers at once.
  fy_clk_if clk_if ();
  fy_tb_rst_if rst_if ();
  fy_phy_if phy_if (.clk(clk_if.cclk));
  fy_tb_clkgen u_clkgen (
      .clk_if(clk_if),
      .rst_if(rst_if)
  );

  initial begin
    rst_if.cresetn = 1'b1;
    rst_if.applied = 1'b1;
  end

  // CHANNEL ON A CLOCK FASTER THAN ITS SET POINT
  // The clock runs at the SP0 period while the set point reads SP2.
  logic fast_clk;
  fy_clk_if fast_clk_if ();
  fy_phy_if fast_phy_if (.clk(fast_clk));

  initial begin
    fast_clk = 1'b0;
    forever #(FastHalfPeriod) fast_clk = ~fast_clk;
  end

  assign fast_clk_if.cclk = fast_clk;

  initial begin
    fast_clk_if.cur_sp = 2'd2;
    fast_clk_if.running = 1'b1;
    fast_clk_if.ack = 1'b0;
  end

  // CLOCK GENERATOR MONITORS
  realtime edge_time;
  realtime period;
  realtime req_rise_time;
  realtime req_fall_time;
  realtime ack_rise_time;
  realtime ack_fall_time;
  int unsigned stopped_edges = 0;

  always @(posedge clk_if.cclk) begin
    period = $realtime - edge_time;
    edge_time = $realtime;
    if (clk_if.running !== 1'b1) stopped_edges++;
  end

  always @(posedge clk_if.req) req_rise_time = $realtime;
  always @(negedge clk_if.req) req_fall_time = $realtime;
  always @(posedge clk_if.ack) ack_rise_time = $realtime;
  always @(negedge clk_if.ack) ack_fall_time = $realtime;

  // HANDSHAKE INPUTS AT REST
  initial begin
    clk_if.req = 1'b0;
    clk_if.sp = 2'd2;
    clk_if.stop = 1'b0;
    clk_if.wake = 1'b0;
    fast_clk_if.req = 1'b0;
    fast_clk_if.sp = 2'd2;
    fast_clk_if.stop = 1'b0;
    fast_clk_if.wake = 1'b0;
    phy_if.req = 1'b0;
    phy_if.req_type = PHY_REQ_INIT;
    phy_if.req_sp = 2'd2;
    phy_if.cmd = '0;
    phy_if.wr_valid = 1'b0;
    fast_phy_if.req = 1'b0;
    fast_phy_if.req_type = PHY_REQ_INIT;
    fast_phy_if.req_sp = 2'd2;
    fast_phy_if.cmd = '0;
    fast_phy_if.wr_valid = 1'b0;
  end

  initial begin
    #(WatchdogTime);
    $display("FAIL watchdog at %0t", $realtime);
    $display("0 passed, 1 failed");
    $fatal(1, "watchdog");
  end

  // CLOCK GENERATOR CHECKS
  function automatic bit near(realtime value, realtime target);
    return value > target - 1ps && value < target + 1ps;
  endfunction

  task automatic clkgen_cases(fy_dev_unit_test test, fy_dev_unit_driver drv);
    realtime waited;
    int unsigned changes;
    int unsigned errors;
    int unsigned declined;
    realtime held_at;
    realtime last_edge;
    bit in_range;

    // rate change inside an INIT, default lock time
    changes = u_clkgen.changes;
    drv.phy_request(PHY_REQ_INIT, 0);
    drv.nop(3);
    waited = ack_rise_time - req_rise_time;
    test.result($sformatf("clkgen SP0 period %0.1f ps", period), near(period, 3125ps
                ) && clk_if.cur_sp == 2'd0);
    test.result($sformatf("clkgen lock 200 ns, ack after %0.1f ns", waited / 1ns),
                waited >= 200ns && waited <= 200ns + 12500ps + 2 * 3125ps + 1ns);
    test.result("clkgen change counted", u_clkgen.changes == changes + 1);
    test.result("clkgen ack fell after req", ack_fall_time > req_fall_time);

    // shorter lock time
    u_clkgen.set_lock_ns(50);
    drv.phy_request(PHY_REQ_INIT, 1);
    drv.nop(3);
    waited = ack_rise_time - req_rise_time;
    test.result($sformatf("clkgen SP1 period %0.1f ps", period), near(period, 6250ps
                ) && clk_if.cur_sp == 2'd1);
    test.result($sformatf("clkgen lock 50 ns, ack after %0.1f ns", waited / 1ns),
                waited >= 50ns && waited <= 50ns + 3125ps + 2 * 6250ps + 1ns);
    u_clkgen.set_lock_ns(200);

    // clock stop in self-refresh
    drv.init(1);
    drv.asap(fy_dev_unit_driver::mk(CMD_SRE));
    drv.gap(drv.t(1, "tSR"));
    stopped_edges = 0;
    changes = u_clkgen.stops;
    fork
      drv.clock_stop(300);
      begin
        wait (clk_if.running === 1'b0);
        waited = $realtime;
        wait (clk_if.running === 1'b1);
        waited = $realtime - waited;
      end
    join
    drv.nop(3);
    test.result($sformatf("clkgen stopped for %0.1f ns", waited / 1ns),
                waited >= 300ns && u_clkgen.stops == changes + 1 && stopped_edges == 0);
    test.result($sformatf("clkgen restarts at the same rate, period %0.1f ps", period), near(
                period, 6250ps) && clk_if.cur_sp == 2'd1);

    // stop timing set by the bench, wake_o low at the stop point
    u_clkgen.set_stop_ack_ns(60, 60);
    u_clkgen.set_stop_delay_ns(10, 10);
    changes = u_clkgen.stops;
    fork
      drv.clock_stop(100);
      begin
        wait (clk_if.running === 1'b0);
        held_at = $realtime;
        last_edge = edge_time;
      end
    join
    drv.nop(3);
    waited = ack_rise_time - req_rise_time;
    test.result($sformatf("clkgen stop acknowledge after %0.1f ns, set to 60", waited / 1ns),
                near(waited, 60ns));
    waited = clk_if.stop_point - ack_rise_time;
    test.result($sformatf("clkgen stop point %0.1f ns after the acknowledge, set to 10",
                          waited / 1ns), near(waited, 10ns));
    test.result($sformatf(
                "clkgen last edge %0.1f ns before the stop point, held %0.1f ns after it",
                (clk_if.stop_point - last_edge) / 1ns, (held_at - clk_if.stop_point) / 1ns),
                last_edge <= clk_if.stop_point && held_at >= clk_if.stop_point &&
                held_at - clk_if.stop_point <= 12500ps && u_clkgen.stops == changes + 1);

    // wake_o high at the stop point
    declined = u_clkgen.stops_declined;
    changes = u_clkgen.stops;
    drv.cyc();
    clk_if.sp   <= clk_if.cur_sp;
    clk_if.stop <= 1'b1;
    clk_if.wake <= 1'b1;
    clk_if.req  <= 1'b1;
    wait (clk_if.ack === 1'b1);
    #50ns;
    test.result("clkgen keeps cclk running with wake_o high at the stop point",
                clk_if.running === 1'b1 && u_clkgen.stops == changes &&
                u_clkgen.stops_declined == declined + 1);
    drv.cyc();
    clk_if.req <= 1'b0;
    while (clk_if.ack !== 1'b0) drv.cyc();
    clk_if.wake <= 1'b0;
    clk_if.stop <= 1'b0;

    // acknowledge and stop delays drawn in their default ranges
    u_clkgen.set_stop_ack_ns(20, 200);
    u_clkgen.set_stop_delay_ns(1, 30);
    in_range = 1;
    for (int k = 0; k < 4; k++) begin
      drv.clock_stop(20);
      drv.nop(3);
      waited = ack_rise_time - req_rise_time;
      if (waited < 20ns - 1ps || waited > 200ns + 1ps) in_range = 0;
      waited = clk_if.stop_point - ack_rise_time;
      if (waited < 1ns - 1ps || waited > 30ns + 1ps) in_range = 0;
    end
    test.result("clkgen draws acknowledge and stop delays within 20 to 200 and 1 to 30 ns",
                in_range);

    // request withdrawn before its acknowledge
    errors = u_clkgen.protocol_errors;
    drv.cyc();
    clk_if.sp   <= clk_if.cur_sp;
    clk_if.stop <= 1'b1;
    clk_if.req  <= 1'b1;
    #10ns;
    clk_if.req <= 1'b0;
    #300ns;
    clk_if.stop <= 1'b0;
    test.result("clkgen flags clk_req fallen before clk_ack",
                u_clkgen.protocol_errors == errors + 1 && clk_if.ack === 1'b0);
    drv.asap(fy_dev_unit_driver::mk(CMD_SRX));
    drv.gap(drv.t(1, "tXSR"));

    // request data changed during the handshake
    errors = u_clkgen.protocol_errors;
    drv.cyc();
    phy_if.req_type <= PHY_REQ_INIT;
    phy_if.req_sp <= 2'd1;
    phy_if.req <= 1'b1;
    drv.wait_phy_ack(1'b1);
    drv.cyc();
    clk_if.sp   <= 2'd1;
    clk_if.stop <= 1'b0;
    clk_if.req  <= 1'b1;
    drv.nop(2);
    clk_if.sp <= 2'd0;
    drv.wait_clk_ack();
    drv.cyc();
    clk_if.req <= 1'b0;
    while (clk_if.ack !== 1'b0) drv.cyc();
    test.result("clkgen flags clk_sp changed in the handshake",
                u_clkgen.protocol_errors == errors + 1);

    // request raised again before the acknowledge fell
    errors = u_clkgen.protocol_errors;
    drv.cyc();
    clk_if.sp  <= 2'd1;
    clk_if.req <= 1'b1;
    drv.wait_clk_ack();
    clk_if.req = 1'b0;
    #1ns;
    clk_if.req = 1'b1;
    #1ns;
    clk_if.req = 1'b0;
    drv.nop(4);
    test.result("clkgen flags clk_req raised with clk_ack high",
                u_clkgen.protocol_errors == errors + 1 && clk_if.ack === 1'b0);
    drv.cyc();
    phy_if.req <= 1'b0;
    drv.wait_phy_ack(1'b0);
  endtask

  // RUN
  initial begin
    automatic fy_dev_cfg cfg = new();
    automatic fy_dev_cfg fast_cfg = new();
    automatic fy_device dev = new("ch0", phy_if, clk_if, cfg);
    automatic fy_device fast_dev = new("fast", fast_phy_if, fast_clk_if, fast_cfg);
    automatic fy_phy_model phy = new("phy0", phy_if, dev, cfg);
    automatic fy_phy_model fast_phy = new("fast phy", fast_phy_if, fast_dev, fast_cfg);
    automatic fy_dev_unit_driver drv = new("ch0", phy_if, clk_if, cfg, dev, phy, 1'b1);
    automatic
    fy_dev_unit_driver
    fast_drv = new(
        "fast", fast_phy_if, fast_clk_if, fast_cfg, fast_dev, fast_phy, 1'b0
    );
    automatic fy_dev_unit_test test = new(drv, fast_drv);

    fork
      dev.run();
      phy.run();
      drv.monitor();
      fast_dev.run();
      fast_phy.run();
      fast_drv.monitor();
    join_none

    // generator state at time zero
    repeat (3) @(posedge clk_if.cclk);
    test.result($sformatf("clkgen starts at SP2, period %0.1f ps", period), near(period, 12500ps
                ) && clk_if.cur_sp == 2'd2 && clk_if.running === 1'b1);

    test.run();
    clkgen_cases(test, drv);
    test.check_totals();
    test.result($sformatf(
                "clkgen protocol errors %0d, all of them provoked", u_clkgen.protocol_errors),
                u_clkgen.protocol_errors == 3);

    dev.report();
    fast_dev.report();
    $display("%0d passed, %0d failed", test.passed, test.failed);
    $finish;
  end

endmodule
