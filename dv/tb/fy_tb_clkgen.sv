// Behavioural clock generator for the controller clock.
module fy_tb_clkgen (
    fy_clk_if    clk_if,
    fy_tb_rst_if rst_if
);
  timeunit 1ps; timeprecision 100fs;

  localparam realtime AckFallDelay = 5ns;
  localparam logic [1:0] BootSp = 2'd2;

  int unsigned lock_ns = 200;  // request to acknowledge of a rate change
  int unsigned restart_ns = 0;  // wake_o to cclk running after a stop
  bit gate_in_lock = 1'b0;  // hold cclk low while locking
  bit lock_gated = 1'b0;
  int unsigned changes = 0;  // rate changes completed
  int unsigned stops = 0;  // times cclk was held low
  int unsigned stops_declined = 0;  // stop requests with wake_o high at the stop point
  int unsigned protocol_errors = 0;

  int draw_state;  // own generator, so the stop draws leave the test's stream alone

  logic [1:0] target_sp;
  bit switch_pending = 1'b0;
  bit stop_gated = 1'b0;  // no rising edge while set
  bit handshake_open = 1'b0;  // request data must hold
  int unsigned handshakes = 0;  // requests seen, so a late stop point finds its own
  logic [1:0] sp_seen;
  logic stop_seen;
  event switched;

  function automatic realtime half_period(input logic [1:0] sp);
    case (sp)
      2'd0: return 1562.5ps;
      2'd1: return 3125ps;
      default: return 6250ps;
    endcase
  endfunction

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    int unsigned value;
    if (high <= low) return low;
    value = $unsigned($random(draw_state));
    return low + value % (high - low + 1);
  endfunction

  task automatic set_lock_ns(int ns);
    lock_ns = ns;
  endtask

  task automatic set_restart_ns(int ns);
    restart_ns = ns;
  endtask

  task automatic set_stop_ack_ns(int unsigned low, int unsigned high);
    clk_if.stop_ack_min_ns = low;
    clk_if.stop_ack_max_ns = high;
  endtask

  task automatic set_stop_delay_ns(int unsigned low, int unsigned high);
    clk_if.stop_delay_min_ns = low;
    clk_if.stop_delay_max_ns = high;
  endtask

  initial begin
    int unsigned fixed;
    int unsigned seed;
    void'($value$plusargs("clk_lock_ns=%d", lock_ns));
    void'($value$plusargs("clk_restart_ns=%d", restart_ns));
    gate_in_lock = $test$plusargs("clk_gate_lock");
    if ($value$plusargs("clk_stop_ack_ns=%d", fixed)) set_stop_ack_ns(fixed, fixed);
    if ($value$plusargs("clk_stop_delay_ns=%d", fixed)) set_stop_delay_ns(fixed, fixed);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    draw_state = int'(seed * 32'h9E37_79B9 + 32'h0000_5A17);
  end

  // CLOCK
  // Rate changes are applied at the end of a high phase and stops at the end
  // of a low phase, so no phase is ever shorter than the faster of the two
  // half periods and a stop never cuts a pulse.
  initial begin : clock_loop
    clk_if.cclk = 1'b0;
    clk_if.cur_sp = BootSp;
    clk_if.running = 1'b1;
    forever begin
      // verilator lint_off ZERODLY
      #(half_period(clk_if.cur_sp));
      // verilator lint_on ZERODLY
      if (stop_gated) begin
        clk_if.running = 1'b0;
        stops++;
        wait (!stop_gated);
        clk_if.running = 1'b1;
      end

      // verilator lint_off ZERODLY
      clk_if.cclk = 1'b1;
      #(half_period(clk_if.cur_sp));
      clk_if.cclk = 1'b0;
      // verilator lint_on ZERODLY

      if (lock_gated) begin
        clk_if.running = 1'b0;
        wait (!lock_gated);
        clk_if.running = 1'b1;
      end

      if (switch_pending) begin
        clk_if.cur_sp  = target_sp;
        switch_pending = 1'b0;
        ->switched;
      end
    end
  end

  // CLOCK STOP
  // The stop point lies a drawn delay after the acknowledge. With wake_o low
  // there and the handshake still open, no rising edge follows until wake_o
  // has been high for the restart delay.
  task automatic stop_after_ack();
    int unsigned serial;
    serial = handshakes;
    // verilator lint_off ZERODLY
    #(real'(clk_if.stop_delay_ns) * 1ns);
    // verilator lint_on ZERODLY
    clk_if.stop_point = $realtime;
    if (clk_if.wake === 1'b1 || clk_if.req !== 1'b1 || clk_if.ack !== 1'b1 ||
        serial != handshakes) begin
      stops_declined++;
      return;
    end
    stop_gated = 1'b1;
    wait (clk_if.wake === 1'b1);

    // A real generator needs a relock or a gate sequence before the clock
    // runs again. It restarts only if wake_o is still high then.
    while (restart_ns > 0) begin
      // verilator lint_off ZERODLY
      #(real'(restart_ns) * 1ns);
      // verilator lint_on ZERODLY
      if (clk_if.wake === 1'b1) break;
      wait (clk_if.wake === 1'b1);
    end
    stop_gated = 1'b0;
  endtask

  // FOUR-PHASE HANDSHAKE
  // The request is not answered before the controller reset has been
  // applied, because until then clk_req_o comes from random flop contents.
  initial begin : handshake
    clk_if.ack = 1'b0;
    wait (rst_if.applied);
    forever begin
      @(posedge clk_if.req);
      handshakes++;

      // Sample the request data just after the rise, because it may change in
      // the same time step as the request.
      #1ps;
      sp_seen = clk_if.sp;
      stop_seen = clk_if.stop;
      handshake_open = 1'b1;

      if (!stop_seen) begin
        lock_gated = gate_in_lock;
        // verilator lint_off ZERODLY
        #(real'(lock_ns) * 1ns);
        // verilator lint_on ZERODLY
        target_sp = sp_seen;
        switch_pending = 1'b1;
        lock_gated = 1'b0;
        @(switched);

        // one whole period at the new rate
        @(posedge clk_if.cclk);
        @(negedge clk_if.cclk);
        changes++;
        clk_if.ack = 1'b1;
      end else begin
        clk_if.stop_ack_ns   = draw(clk_if.stop_ack_min_ns, clk_if.stop_ack_max_ns);
        clk_if.stop_delay_ns = draw(clk_if.stop_delay_min_ns, clk_if.stop_delay_max_ns);
        // verilator lint_off ZERODLY
        #(real'(clk_if.stop_ack_ns) * 1ns - 1ps);
        // verilator lint_on ZERODLY
        if (clk_if.req === 1'b1) begin
          clk_if.ack = 1'b1;
          fork
            stop_after_ack();
          join_none
        end
      end

      wait (clk_if.req === 1'b0);
      if (clk_if.ack !== 1'b1 && rst_if.cresetn === 1'b1) begin
        protocol_errors++;
        $error("%m: clk_req fell before clk_ack rose");
      end
      #(AckFallDelay);
      clk_if.ack = 1'b0;
      handshake_open = 1'b0;
    end
  end

  // PROTOCOL CHECKS
  always @(posedge clk_if.req) begin
    if (rst_if.applied && clk_if.ack === 1'b1) begin
      protocol_errors++;
      $error("%m: clk_req rose while clk_ack was high");
    end
  end

  always @(clk_if.sp or clk_if.stop) begin
    if (handshake_open && (clk_if.sp !== sp_seen || clk_if.stop !== stop_seen)) begin
      protocol_errors++;
      $error("%m: clk_sp or clk_stop changed during the handshake");
    end
  end

endmodule
