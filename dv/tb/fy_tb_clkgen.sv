// Behavioural clock generator for the controller clock.
module fy_tb_clkgen (
    fy_clk_if    clk_if,
    fy_tb_rst_if rst_if
);
  timeunit 1ps; timeprecision 100fs;

  localparam realtime AckFallDelay = 5ns;
  localparam realtime StopAckDelay = 5ns;
  localparam logic [1:0] BootSp = 2'd2;

  int unsigned lock_ns = 200;  // request to acknowledge of a rate change
  int unsigned restart_ns = 0;  // wake_o to cclk running after a stop
  bit gate_in_lock = 1'b0;  // hold cclk low while locking
  bit lock_gated = 1'b0;
  int unsigned changes = 0;  // rate changes completed
  int unsigned stops = 0;  // times cclk was held low
  int unsigned protocol_errors = 0;

  logic [1:0] target_sp;
  bit switch_pending = 1'b0;
  bit stop_pending = 1'b0;
  bit handshake_open = 1'b0;  // request data must hold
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

  task automatic set_lock_ns(int ns);
    lock_ns = ns;
  endtask

  task automatic set_restart_ns(int ns);
    restart_ns = ns;
  endtask

  initial begin
    void'($value$plusargs("clk_lock_ns=%d", lock_ns));
    void'($value$plusargs("clk_restart_ns=%d", restart_ns));
    gate_in_lock = $test$plusargs("clk_gate_lock");
  end

  // CLOCK
  // Rate changes and stops are applied only at the end of a low phase, so no
  // phase is ever shorter than the faster of the two half periods.
  initial begin : clock_loop
    clk_if.cclk = 1'b0;
    clk_if.cur_sp = BootSp;
    clk_if.running = 1'b1;
    forever begin
      // verilator lint_off ZERODLY
      #(half_period(clk_if.cur_sp));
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

      if (stop_pending) begin
        stop_pending = 1'b0;
        if (!clk_if.wake) begin
          clk_if.running = 1'b0;
          stops++;
          wait (clk_if.wake === 1'b1);

          // A real generator needs a relock or a gate sequence before the
          // clock runs again. It restarts only if wake_o is still high then.
          while (restart_ns > 0) begin
            // verilator lint_off ZERODLY
            #(real'(restart_ns) * 1ns);
            // verilator lint_on ZERODLY
            if (clk_if.wake === 1'b1) break;
            wait (clk_if.wake === 1'b1);
          end
          clk_if.running = 1'b1;
        end
      end
    end
  end

  // FOUR-PHASE HANDSHAKE
  // The request is not answered before the controller reset has been
  // applied, because until then clk_req_o comes from random flop contents.
  initial begin : handshake
    clk_if.ack = 1'b0;
    wait (rst_if.applied);
    forever begin
      @(posedge clk_if.req);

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
        #(StopAckDelay);
        clk_if.ack   = 1'b1;
        stop_pending = 1'b1;
      end

      wait (clk_if.req === 1'b0);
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
