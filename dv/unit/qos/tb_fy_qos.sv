// Unit testbench for the admission arbiters and port regulators.
`timescale 1ps / 1ps

module tb_fy_qos;
  import fy_pkg::*;

  // PARAMETERS
  parameter int unsigned NUM_PORTS = 4;
  parameter int unsigned RT_PORT = MAX_PORTS;

  localparam int unsigned Period = 3200;
  localparam int unsigned DriveDelay = 200;  // after the rising edge
  localparam int unsigned SampleDelay = Period - 200;
  localparam int unsigned ShareWindow = 10000;
  localparam int unsigned StarveSlack = 3;  // grants to other starved ports
  localparam int unsigned OneToken = 256;
  localparam int Floor = -512;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned RtIndex = (RT_PORT < NUM_PORTS) ? RT_PORT : 0;  // only used with a real-time port
  localparam int unsigned RtRate = 32'h0080;  // real-time rate of rt_share, rt_rate

  typedef enum int unsigned {
    MODE_OFF,
    MODE_SATURATE,
    MODE_RANDOM
  } mode_e;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(Period / 2) clk = ~clk;

  // DUT
  ctrl_cfg_t                                      cfg;
  port_cfg_t [   NUM_PORTS-1:0]                   port_cfg;
  logic                                           stop;
  logic      [   NUM_PORTS-1:0][NUM_CHANNELS-1:0] req_valid;
  logic      [   NUM_PORTS-1:0][NUM_CHANNELS-1:0] req_ready;
  mem_req_t  [   NUM_PORTS-1:0][NUM_CHANNELS-1:0] req;
  logic      [NUM_CHANNELS-1:0]                   space_gen;
  logic      [NUM_CHANNELS-1:0]                   space_rt;
  logic      [NUM_CHANNELS-1:0]                   spare_gen;
  logic      [NUM_CHANNELS-1:0]                   spare_rt;
  logic      [NUM_CHANNELS-1:0]                   adm_valid;
  mem_req_t  [NUM_CHANNELS-1:0]                   adm;
  logic      [NUM_CHANNELS-1:0]                   adm_in_budget;
  logic      [NUM_CHANNELS-1:0]                   rt_wait;

  fy_qos #(
      .NUM_PORTS(NUM_PORTS),
      .RT_PORT  (RT_PORT)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .port_cfg_i     (port_cfg),
      .stop_i         (stop),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .space_gen_i    (space_gen),
      .space_rt_i     (space_rt),
      .spare_gen_i    (spare_gen),
      .spare_rt_i     (spare_rt),
      .adm_valid_o    (adm_valid),
      .adm_o          (adm),
      .adm_in_budget_o(adm_in_budget),
      .rt_wait_o      (rt_wait)
  );

  // BUCKET LEVELS
  // The level itself is compared with the model, so token accounting is
  // checked directly and not only through the classes it selects.
  int dut_level[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_level_probe
    assign dut_level[p] = int'(u_dut.g_bucket[p].u_bucket.level_q);
  end

  // TEST SETTINGS
  string test_name = "random";
  int unsigned cycles = 100000;
  int unsigned space_percent[NUM_CHANNELS];
  int unsigned space_rt_extra_percent = 50;
  int unsigned spare_percent[NUM_CHANNELS];  // of the cycles with space, margin also free
  int unsigned stop_percent = 0;  // chance per cycle that a stop window starts
  int unsigned admit_toggle_percent = 0;
  int unsigned reset_percent = 0;  // chance per cycle that a reset starts
  int unsigned deadline_percent[NUM_PORTS];
  int unsigned deadline_max[NUM_PORTS];
  mode_e mode[NUM_PORTS][NUM_CHANNELS];
  int unsigned valid_percent[NUM_PORTS][NUM_CHANNELS];
  int unsigned mode_period = 0;  // cycles between new traffic mixes, zero never

  // ERRORS
  int unsigned errors = 0;
  int unsigned cycle = 0;

  function automatic void error(input string message);
    errors++;
    if (errors <= MaxErrors) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // REQUEST SOURCE
  class port_request;
    mem_req_t req;

    function new(input int unsigned port, input int unsigned channel, input bit read_only,
                 input int unsigned deadline_chance, input int unsigned deadline_top);
      req.write = read_only ? 1'b0 : 1'($urandom_range(1));
      req.port = PORT_W'(port);
      req.baddr = BURST_ADDR_W'({$urandom, $urandom});
      req.baddr[3] = 1'(channel);
      req.slot = ROB_SLOT_W'($urandom);
      req.deadline = ($urandom_range(99) < deadline_chance) ?
          DEADLINE_W'($urandom_range(1, deadline_top)) : '0;
      req.strb = AXI_STRB_W'($urandom);
      for (int w = 0; w < AXI_DATA_W / 32; w++) begin
        req.data[w*32+:32] = $urandom;
      end
    endfunction
  endclass

  // MODEL STATE
  bit in_reset = 1'b1;
  int level[NUM_PORTS];  // 1/256 tokens
  int unsigned rate_q[NUM_PORTS];  // configuration seen by the design this cycle
  int unsigned burst_q[NUM_PORTS];
  int unsigned starve_m1_q[NUM_PORTS];
  bit admit_q;
  int unsigned waited[NUM_PORTS][NUM_CHANNELS];  // cycles, as the design counts them
  bit starved[NUM_PORTS][NUM_CHANNELS];
  int unsigned grantable_wait[NUM_PORTS][NUM_CHANNELS];  // cycles the request could have gone
  bit expect_valid[NUM_CHANNELS];
  mem_req_t expect_req[NUM_CHANNELS];
  bit expect_in_budget[NUM_CHANNELS];
  int unsigned gap[NUM_PORTS][NUM_CHANNELS];
  bit taken[NUM_PORTS][NUM_CHANNELS];  // sampled before the edge

  // STATISTICS
  int unsigned grants[NUM_PORTS][NUM_CHANNELS];
  int unsigned class_count[4];
  int unsigned port_class_count[NUM_PORTS][4];
  int unsigned budget_flag_count[2];  // admissions flagged over and within budget
  int unsigned starved_over_count = 0;  // rule 1 grants while over budget
  int unsigned withheld_count = 0;  // slots kept from ports over budget
  int unsigned margin_count = 0;  // slots kept from ports over budget for the margin
  int unsigned worst_wait = 0;
  int unsigned worst_bound = 0;
  int unsigned resets_done = 0;
  int unsigned stop_cycles = 0;
  int unsigned reset_grants = 0;  // grants in the first cycle that may grant after a reset
  int unsigned since_reset = 0;
  int unsigned share_port = 3;
  int unsigned share_channel_mask = 1;
  int unsigned measure_start = 0;
  int unsigned share_log[$];  // grants of share_port per cycle
  int unsigned channel_log[$];  // all grants of the masked channels per cycle

  function automatic void model_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      level[p] = 0;
      rate_q[p] = 0;
      burst_q[p] = 0;
      starve_m1_q[p] = 32'hFFFF;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        waited[p][c] = 0;
        starved[p][c] = 1'b0;
        grantable_wait[p][c] = 0;
        taken[p][c] = 1'b0;
      end
    end
    admit_q = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      expect_valid[c] = 1'b0;
    end
  endfunction

  function automatic bit port_space(input int unsigned p, input int unsigned c);
    return (p == RT_PORT) ? space_rt[c] : space_gen[c];
  endfunction

  function automatic bit port_spare(input int unsigned p, input int unsigned c);
    return (p == RT_PORT) ? spare_rt[c] : spare_gen[c];
  endfunction

  // CHECK AND MODEL UPDATE
  // Runs just before a rising edge, with the inputs and outputs of the cycle
  // settled. Expected values come from the model state, never from the design.
  function automatic void check_cycle();
    bit          open;
    int unsigned cost               [NUM_PORTS];
    bit          in_budget          [NUM_PORTS];
    int unsigned share_grants = 0;
    int unsigned channel_grants = 0;

    if (in_reset) begin
      if (req_ready != '0) error("ready during reset");
      if (adm_valid != '0) error("admitted request during reset");
      return;
    end

    open = admit_q && !stop;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (dut_level[p] != level[p]) begin
        error($sformatf(
              "port %0d bucket holds %0d/256 tokens, model %0d/256", p, dut_level[p], level[p]));
      end
      cost[p] = 0;
      in_budget[p] = level[p] >= int'(OneToken);
    end

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      bit          want                  [NUM_PORTS];
      bit          urgent                [NUM_PORTS];
      bit          budget_waiting = 1'b0;
      bit          over_wanted = 1'b0;
      bit          over_spare = 1'b0;
      int unsigned granted = NUM_PORTS;
      int unsigned count = 0;
      int unsigned top_class = 4;
      int unsigned grant_class = 4;

      // registered output
      if (expect_valid[c]) begin
        if (!adm_valid[c]) begin
          error($sformatf("channel %0d lost the request granted last cycle", c));
        end else if (adm[c] != expect_req[c]) begin
          error($sformatf("channel %0d admitted %h, expected %h", c, adm[c], expect_req[c]));
        end else if (adm_in_budget[c] !== expect_in_budget[c]) begin
          error($sformatf(
                "channel %0d flagged its admission %s budget, expected %s",
                c,
                adm_in_budget[c] ? "within" : "over",
                expect_in_budget[c] ? "within" : "over"
                ));
        end else begin
          budget_flag_count[expect_in_budget[c]]++;
        end
      end else if (adm_valid[c]) begin
        error($sformatf("channel %0d admitted a request nobody was granted", c));
      end

      // classes of this cycle
      // A port over budget gets no slot while a port within budget has a
      // request for the channel, with or without queue space, nor while the
      // queue holds no more than its margin. Only the real-time port is
      // urgent, whenever it is within budget. The deadline of a general
      // port plays no part in admission.
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (req_valid[p][c] && in_budget[p]) budget_waiting = 1'b1;
      end

      // The scheduler is told when the real-time port offers a request
      // within budget, granted or not.
      if (rt_wait[c] !== ((RT_PORT < NUM_PORTS) && req_valid[RtIndex][c] && in_budget[RtIndex]))
          begin
        error($sformatf("channel %0d real-time wait flag %b", c, rt_wait[c]));
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        int unsigned cls;
        bit          spare;
        want[p] = req_valid[p][c] && open && port_space(p, c);
        spare = port_spare(p, c);
        urgent[p] = in_budget[p] && (p == RT_PORT);
        cls = starved[p][c] ? 0 : urgent[p] ? 1 : in_budget[p] ? 2 : 3;
        if (want[p] && cls == 3) over_wanted = 1'b1;
        if (want[p] && cls == 3 && spare) over_spare = 1'b1;
        if (want[p] && cls < top_class && !(cls == 3 && (budget_waiting || !spare))) begin
          top_class = cls;
        end
        if (req_ready[p][c]) begin
          count++;
          granted = p;
          grant_class = cls;
        end
      end

      if (count > 1) error($sformatf("channel %0d granted %0d ports", c, count));
      if (granted < NUM_PORTS) begin
        if (!req_valid[granted][c]) begin
          error($sformatf("channel %0d took from port %0d without a request", c, granted));
        end
        if (!port_space(granted, c)) error($sformatf("channel %0d granted without space", c));
        if (!open) error($sformatf("channel %0d granted while closed", c));
        if (grant_class == 3 && budget_waiting) begin
          error($sformatf(
                "channel %0d granted port %0d over budget while a port within budget waited",
                c,
                granted
                ));
        end else if (grant_class == 3 && !port_spare(granted, c)) begin
          error($sformatf(
                "channel %0d granted port %0d over budget with the margin not free", c, granted));
        end else if (grant_class != top_class) begin
          error($sformatf(
                "channel %0d granted port %0d of class %0d while class %0d waited",
                c,
                granted,
                grant_class,
                top_class
                ));
        end
        if (grant_class < 4) begin
          class_count[grant_class]++;
          port_class_count[granted][grant_class]++;
        end
        cost[granted]++;
        grants[granted][c]++;
        if (granted == share_port && share_channel_mask[c]) share_grants++;
        if (share_channel_mask[c]) channel_grants++;
        expect_req[c] = req[granted][c];
        expect_in_budget[c] = in_budget[granted];
        if (grant_class == 0 && !in_budget[granted]) starved_over_count++;
        if (since_reset == 1) reset_grants++;
      end else if (top_class < 4) begin
        error($sformatf("channel %0d left a wanted slot idle", c));
      end
      if (top_class == 4 && over_wanted && budget_waiting) withheld_count++;
      if (top_class == 4 && over_wanted && !over_spare && !budget_waiting) margin_count++;
      expect_valid[c] = granted < NUM_PORTS;

      // starvation counters and bound
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit waiting;
        waiting = req_valid[p][c] && !req_ready[p][c];
        taken[p][c] = req_valid[p][c] && req_ready[p][c];
        if (req_ready[p][c]) begin
          int unsigned bound;
          bound = starve_m1_q[p] + 1;
          if (grantable_wait[p][c] > worst_wait) worst_wait = grantable_wait[p][c];
          if (bound < 65536 && grantable_wait[p][c] > bound + StarveSlack) begin
            error($sformatf(
                  "port %0d channel %0d waited %0d usable cycles, bound %0d",
                  p,
                  c,
                  grantable_wait[p][c],
                  bound
                  ));
          end
          if (bound < 65536 && grantable_wait[p][c] > worst_bound + bound) begin
            worst_bound = grantable_wait[p][c] - bound;
          end
        end
        starved[p][c] = waiting && (waited[p][c] >= starve_m1_q[p]);
        if (waiting) begin
          if (waited[p][c] < 32'hFFFF) waited[p][c]++;
          if (want[p]) grantable_wait[p][c]++;
        end else begin
          waited[p][c] = 0;
          grantable_wait[p][c] = 0;
        end
      end
    end

    // token buckets
    for (int p = 0; p < NUM_PORTS; p++) begin
      int next;
      next = level[p] + int'(rate_q[p]) - int'(cost[p] * OneToken);
      if (next > int'(burst_q[p] * OneToken)) next = burst_q[p] * OneToken;
      if (next < Floor) next = Floor;
      level[p] = next;
    end

    // registered configuration
    admit_q = cfg.admit_en;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rate_q[p] = 32'(port_cfg[p].rate);
      burst_q[p] = 32'(port_cfg[p].burst);
      starve_m1_q[p] = (port_cfg[p].starve_bound == 0) ? 0 : 32'(port_cfg[p].starve_bound) - 1;
    end

    if (stop) stop_cycles++;
    since_reset++;
    if (cycle >= measure_start) begin
      share_log.push_back(share_grants);
      channel_log.push_back(channel_grants);
    end
  endfunction

  // DRIVERS
  int unsigned stop_left = 0;
  int unsigned reset_left = 0;

  function automatic void drive_requests(input bit restart);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (restart) begin
          req_valid[p][c] = 1'b0;
          gap[p][c] = 0;
        end else if (taken[p][c]) begin
          req_valid[p][c] = 1'b0;
          gap[p][c] = (mode[p][c] == MODE_RANDOM) ? $urandom_range(3) : 0;
        end
        if (!req_valid[p][c] && mode[p][c] != MODE_OFF) begin
          if (gap[p][c] > 0) begin
            gap[p][c]--;
          end else if (mode[p][c] == MODE_SATURATE || $urandom_range(
                  99
              ) < valid_percent[p][c]) begin
            port_request item;
            item = new(p, c, p == RT_PORT, deadline_percent[p], deadline_max[p]);
            req[p][c] = item.req;
            req_valid[p][c] = 1'b1;
          end
        end
      end
    end
  endfunction

  function automatic void drive_cycle();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      space_gen[c] = $urandom_range(99) < space_percent[c];
      space_rt[c]  = space_gen[c] || ($urandom_range(99) < space_rt_extra_percent);
      spare_gen[c] = space_gen[c] && ($urandom_range(99) < spare_percent[c]);
      spare_rt[c]  = space_rt[c] && (spare_gen[c] || ($urandom_range(99) < spare_percent[c]));
    end
    if (stop_left > 0) begin
      stop_left--;
    end else if ($urandom_range(999) < stop_percent) begin
      stop_left = $urandom_range(1, 40);
    end
    stop = stop_left > 0;
    if ($urandom_range(999) < admit_toggle_percent) begin
      cfg.admit_en = !cfg.admit_en;
    end
  endfunction

  // CONFIGURATION
  function automatic void set_port(input int unsigned p, input int unsigned rate,
                                   input int unsigned burst, input int unsigned weight,
                                   input int unsigned starve_bound);
    port_cfg[p].rate = 16'(rate);
    port_cfg[p].burst = 16'(burst);
    port_cfg[p].weight = 8'(weight);
    port_cfg[p].starve_bound = 16'(starve_bound);
  endfunction

  function automatic void randomize_modes();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        case ($urandom_range(
            3
        ))
          0: mode[p][c] = MODE_OFF;
          1: mode[p][c] = MODE_SATURATE;
          default: mode[p][c] = MODE_RANDOM;
        endcase
        valid_percent[p][c] = $urandom_range(10, 90);
      end
    end
  endfunction

  function automatic void randomize_config();
    int unsigned rates [6] = '{0, 32'h0020, 32'h0040, 32'h0100, 32'h0400, 0};
    int unsigned bursts[5] = '{0, 1, 2, 8, 64};
    for (int p = 0; p < NUM_PORTS; p++) begin
      rates[5] = $urandom_range(32'h0200);
      set_port(p, rates[$urandom_range(5)], bursts[$urandom_range(4)], $urandom_range(8),
               $urandom_range(1, 120));
    end
    // The real-time port needs a budget to be urgent at all.
    if (RT_PORT < NUM_PORTS) begin
      set_port(RtIndex, $urandom_range(32'h0020, 32'h0200), bursts[$urandom_range(1, 4)],
               $urandom_range(8), $urandom_range(1, 120));
    end
    randomize_modes();
    mode_period = 2000;
    cfg.urgent_thresh = DEADLINE_W'($urandom_range(2, 10));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      space_percent[c] = $urandom_range(50, 100);
    end
    space_rt_extra_percent = $urandom_range(0, 100);
    stop_percent = 5;
    admit_toggle_percent = 2;
    reset_percent = 1;
    for (int p = 0; p < NUM_PORTS; p++) deadline_percent[p] = 40;
    for (int c = 0; c < NUM_CHANNELS; c++) spare_percent[c] = $urandom_range(30, 100);
  endfunction

  function automatic void saturate_all(input int unsigned channel_mask);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        mode[p][c] = channel_mask[c] ? MODE_SATURATE : MODE_OFF;
      end
    end
  endfunction

  function automatic void setup_test();
    cfg = '0;
    cfg.admit_en = 1'b1;
    cfg.urgent_thresh = DEADLINE_W'(4);
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p] = '0;
      set_port(p, 32'h0100, 64, 1, 256);
      deadline_percent[p] = 0;
      deadline_max[p] = 12;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      space_percent[c] = 100;
      spare_percent[c] = 100;
    end
    space_rt_extra_percent = 0;
    saturate_all(32'b11);

    case (test_name)
      "random": randomize_config();
      "reset": begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          set_port(p, 32'h0080, 8, p + 1, 40);
        end
        reset_percent = 5;
        for (int p = 0; p < NUM_PORTS; p++) deadline_percent[p] = 30;
        space_percent[0] = 80;
      end
      "share_ch0", "share_both", "share_space", "share_regulated": begin
        // Ports 0 to 2 take every slot they can. The share port is programmed to 25%.
        for (int p = 0; p < NUM_PORTS - 1; p++) begin
          set_port(p, 32'h0400, 64, 1, 4096);
        end
        set_port(share_port, 32'h0040, 64, 1, 4096);
        if (test_name != "share_both") begin
          for (int c = 1; c < NUM_CHANNELS; c++) mode[share_port][c] = MODE_OFF;
        end else begin
          share_channel_mask = 32'b11;
        end
        if (test_name == "share_space") space_percent[0] = 80;
        if (test_name == "share_regulated") begin
          // Every port uses channel 0 alone, and the aggressors are regulated to
          // 31.25% each, so the rates add up to more than the channel.
          saturate_all(32'b01);
          for (int p = 0; p < NUM_PORTS - 1; p++) begin
            set_port(p, 32'h0050, 64, 1, 4096);
          end
        end
        measure_start = 100;
      end
      "weights": begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          set_port(p, 32'h0400, 64, p + 1, 4096);
        end
        // A real-time port within budget would go first, so it stays idle.
        if (RT_PORT < NUM_PORTS) begin
          for (int c = 0; c < NUM_CHANNELS; c++) mode[RtIndex][c] = MODE_OFF;
        end
        measure_start = 100;
      end
      "urgent_share": begin
        // Ports 0 to 2 stay within budget with urgent deadlines on every
        // request, and the queue has space in 30% of the cycles. The share
        // port has no deadline and equal weight, so it is owed a quarter of
        // the slots.
        saturate_all(32'b01);
        cfg.urgent_thresh = DEADLINE_W'(13);
        for (int p = 0; p < NUM_PORTS - 1; p++) begin
          set_port(p, 32'h0400, 64, 1, 4096);
          deadline_percent[p] = 100;
        end
        set_port(share_port, 32'h0400, 64, 1, 4096);
        space_percent[0] = 30;
        measure_start = 100;
      end
      "over_margin": begin
        // Ports 0 to 2 run over budget. The margin is free in 40% of the
        // cycles with space, and only then may they take an idle slot.
        saturate_all(32'b01);
        for (int p = 0; p < NUM_PORTS - 1; p++) begin
          set_port(p, 32'h0010, 64, 1, 4096);
        end
        set_port(share_port, 32'h0040, 64, 1, 4096);
        mode[share_port][0] = MODE_RANDOM;
        valid_percent[share_port][0] = 20;
        spare_percent[0] = 40;
        measure_start = 100;
      end
      "starve_tight": begin
        // Every port is over budget and starves after one or two cycles, so
        // the starved ports are served in turn.
        for (int p = 0; p < NUM_PORTS; p++) begin
          set_port(p, 0, 0, 1, 1 + p % 2);
        end
        space_percent[0] = 70;
      end
      "starve": begin
        // The last port is always over budget and never sees an idle slot.
        for (int p = 0; p < NUM_PORTS; p++) begin
          set_port(p, 32'h0400, 64, 1, 50);
        end
        set_port(NUM_PORTS - 1, 0, 0, 1, 50);
      end
      "rt_over_budget", "rt_rate", "rt_share", "rt_space_wait", "rt_any_deadline": begin
        if (RT_PORT >= NUM_PORTS) begin
          $display("TEST FAILED: %s needs a real-time port", test_name);
          $fatal(1, "no real-time port");
        end
        deadline_percent[RtIndex] = 100;
        cfg.urgent_thresh = DEADLINE_W'(13);
        if (test_name == "rt_over_budget") begin
          // Every real-time request is urgent and the port never has a token.
          // Its queue space is that of the general ports, so it sees no idle slot.
          for (int p = 0; p < NUM_PORTS; p++) begin
            set_port(p, 32'h0400, 64, 4, 100);
          end
          set_port(RtIndex, 0, 0, 1, 100);
          space_percent[0] = 90;
          space_percent[1] = 90;
        end else if (test_name == "rt_space_wait") begin
          // Channel 0 alone. The general ports are within budget now and
          // then and often find only the reserve free, which the real-time
          // port over budget must leave alone while they wait.
          saturate_all(32'b01);
          for (int p = 0; p < NUM_PORTS; p++) begin
            set_port(p, 32'h0010, 64, 1, 4096);
          end
          set_port(RtIndex, 32'h0020, 64, 1, 4096);
          space_percent[0] = 30;
          space_rt_extra_percent = 100;
        end else if (test_name == "rt_rate" || test_name == "rt_any_deadline") begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            set_port(p, 32'h0400, 64, 1, 100);
          end
          set_port(RtIndex, RtRate, 8, 1, 100);
          measure_start = 100;
          if (test_name == "rt_any_deadline") begin
            // Real-time deadlines over their whole range, none included,
            // against general requests that are all urgent by deadline.
            deadline_percent[RtIndex] = 70;
            deadline_max[RtIndex] = 255;
            for (int p = 0; p < NUM_PORTS; p++) begin
              if (p != RtIndex) deadline_percent[p] = 100;
            end
          end
        end else begin
          // Channel 0 alone, as the victim, aggressor and real-time port of
          // the isolation test, with the real-time port at half the channel.
          saturate_all(32'b01);
          share_port = 0;
          set_port(0, 32'h0040, 64, 1, 256);
          set_port(1, 32'h0010, 64, 8, 32'hFFFF);
          set_port(RtIndex, RtRate, 64, 1, 256);
          measure_start = 100;
        end
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
  endfunction

  // SHARE WINDOWS
  // Every window of ShareWindow cycles that starts inside the measurement is
  // checked, so the figure is a minimum over sliding windows.
  function automatic void check_share(input bit relative);
    int unsigned in_window = 0;
    int unsigned channel_in_window = 0;
    int unsigned worst = 32'hFFFF_FFFF;
    int unsigned worst_channel = 0;
    real         worst_ratio = 1.0e9;
    real         target;
    int unsigned windows = 0;

    for (int i = 0; i < share_log.size(); i++) begin
      in_window += share_log[i];
      channel_in_window += channel_log[i];
      if (i >= ShareWindow) begin
        in_window -= share_log[i-ShareWindow];
        channel_in_window -= channel_log[i-ShareWindow];
      end
      if (i >= ShareWindow - 1) begin
        real ratio;
        windows++;
        // The programmed share is the rate, or 25% of the slots given in the window.
        target = relative ? 0.25 * real'(channel_in_window) :
            real'(port_cfg[share_port].rate) / 256.0 * real'(ShareWindow);
        ratio = real'(in_window) / target;
        if (ratio < worst_ratio) begin
          worst_ratio = ratio;
          worst = in_window;
          worst_channel = channel_in_window;
        end
      end
    end
    if (windows == 0) begin
      error("no complete share window");
      return;
    end
    $display(
        "share: port %0d, %0d windows of %0d cycles, worst %0d grants of %0d (%.4f of its share)",
        share_port, windows, ShareWindow, worst, worst_channel, worst_ratio);
    if (worst_ratio < 0.95) begin
      error($sformatf(
            "port %0d got %.4f of its share in a window, limit 0.95", share_port, worst_ratio));
    end
  endfunction

  // REPORT AND TEST CHECKS
  function automatic void report();
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("port %0d grants: channel 0 %0d, channel 1 %0d", p, grants[p][0], grants[p][1]);
    end
    $display("grant classes: starved %0d, urgent %0d, in budget %0d, over budget %0d",
             class_count[0], class_count[1], class_count[2], class_count[3]);
    $display(
        "longest wait %0d usable cycles, at most %0d past its bound; %0d resets, %0d stop cycles",
        worst_wait, worst_bound, resets_done, stop_cycles);
    $display("admissions flagged within budget %0d, over budget %0d", budget_flag_count[1],
             budget_flag_count[0]);
    $display("slots kept from ports over budget for a port within budget %0d", withheld_count);

    case (test_name)
      "random": begin
        // Without a real-time port no request is urgent at admission.
        for (int k = 0; k < 4; k++) begin
          if (k == 1 && RT_PORT >= NUM_PORTS) begin
            if (class_count[k] != 0) error("urgent grant without a real-time port");
          end else if (class_count[k] == 0) begin
            error($sformatf("grant class %0d never seen", k));
          end
        end
        if (resets_done == 0 || reset_grants == 0) error("no reset followed by traffic");
        if (budget_flag_count[0] == 0 || budget_flag_count[1] == 0) begin
          error("admissions were not flagged both within and over budget");
        end
        if (stop_cycles == 0) error("stop never raised");
      end
      "reset": begin
        if (resets_done < 10 || reset_grants == 0) error("too few resets followed by traffic");
      end
      "share_ch0", "share_regulated": check_share(1'b0);
      "share_both": check_share(1'b0);
      "share_space": check_share(1'b1);
      "weights": begin
        int unsigned weight_sum = 0;
        for (int p = 0; p < NUM_PORTS; p++) weight_sum += (p == RT_PORT) ? 0 : p + 1;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          int unsigned total = 0;
          for (int p = 0; p < NUM_PORTS; p++) total += grants[p][c];
          for (int p = 0; p < NUM_PORTS; p++) begin
            real share;
            real expected;
            if (p == RT_PORT) continue;
            share = real'(grants[p][c]) / real'(total);
            expected = real'(p + 1) / real'(weight_sum);
            $display("channel %0d port %0d share %.4f, weight share %.4f", c, p, share, expected);
            if (share < expected - 0.01 || share > expected + 0.01) begin
              error($sformatf(
                    "channel %0d port %0d share %.4f, expected %.4f", c, p, share, expected));
            end
          end
        end
      end
      "starve_tight": begin
        if (worst_bound == 0) error("no request waited past its bound");
        if (starved_over_count == 0) error("no starved port was granted over budget");
      end
      "starve": begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (grants[NUM_PORTS-1][c] < cycles / (50 + StarveSlack + 1)) begin
            error($sformatf("starved port got %0d grants on channel %0d", grants[NUM_PORTS-1][c], c
                  ));
          end
        end
        if (class_count[0] == 0) error("no starvation grant");
      end
      "rt_over_budget": begin
        // Only the starvation bound admits the port. A grant needs 100 cycles
        // of waiting, and a few cycles without queue space may add to that.
        if (starved_over_count == 0) error("no starved port was granted over budget");
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (grants[RtIndex][c] < cycles / (100 + StarveSlack + 10) ||
              grants[RtIndex][c] > cycles / 100 + 1) begin
            error($sformatf(
                  "real-time port over budget got %0d grants on channel %0d in %0d cycles",
                  grants[RtIndex][c],
                  c,
                  cycles
                  ));
          end
        end
        if (port_class_count[RtIndex][0] != grants[RtIndex][0] + grants[RtIndex][1]) begin
          error($sformatf(
                "real-time port got %0d of %0d grants by starvation",
                port_class_count[RtIndex][0],
                grants[RtIndex][0] + grants[RtIndex][1]
                ));
        end
      end
      "rt_space_wait": begin
        int unsigned over_grants;
        over_grants = port_class_count[RtIndex][3];
        $display("real-time grants over budget %0d", over_grants);
        if (withheld_count == 0) error("no slot was kept from the real-time port over budget");
        if (over_grants == 0) error("the real-time port was never granted over budget");
      end
      "urgent_share": check_share(1'b1);
      "over_margin": begin
        $display("slots kept from ports over budget for the margin %0d", margin_count);
        if (margin_count == 0) error("no slot was kept from a port over budget for the margin");
        if (class_count[3] == 0) error("no grant over budget");
      end
      "rt_rate", "rt_any_deadline": begin
        // The general ports take every other slot, so the urgent real-time
        // port gets its rate and never more than its burst beyond it.
        int unsigned total;
        real expected;
        total = grants[RtIndex][0] + grants[RtIndex][1];
        expected = real'(RtRate) / 256.0 * real'(cycles);
        $display("real-time grants %0d, rate gives %.1f", total, expected);
        if (real'(total) < expected - 3.0 || real'(total) > expected + 8.0 + 3.0) begin
          error($sformatf("real-time port got %0d grants, rate gives %.1f", total, expected));
        end
        if (port_class_count[RtIndex][1] != total) begin
          error(
              $sformatf(
              "real-time port got %0d of %0d grants as urgent", port_class_count[RtIndex][1], total
              ));
        end
      end
      "rt_share": begin
        int unsigned total = 0;
        for (int p = 0; p < NUM_PORTS; p++) total += grants[p][0];
        check_share(1'b0);
        $display("channel 0: real-time share %.4f", real'(grants[RtIndex][0]) / real'(total));
        if (real'(grants[RtIndex][0]) < 0.95 * real'(RtRate) / 256.0 * real'(cycles)) begin
          error($sformatf(
                "real-time port got %0d grants on channel 0, below its rate", grants[RtIndex][0]));
        end
      end
      default: ;
    endcase
  endfunction

  // MAIN
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", cycles));
    setup_test();
    model_reset();
    stop = 1'b0;
    req_valid = '0;
    req = '0;
    space_gen = '0;
    space_rt = '0;

    // reset at start, with requests already waiting in the first free cycle
    repeat (3) @(posedge clk);
    #(DriveDelay);
    rst_n = 1'b1;
    in_reset = 1'b0;
    drive_requests(1'b1);
    drive_cycle();

    while (cycle < cycles) begin
      #(SampleDelay - DriveDelay);
      check_cycle();
      @(posedge clk);
      #(DriveDelay);
      cycle++;

      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) begin
          rst_n = 1'b1;
          in_reset = 1'b0;
          since_reset = 0;
          model_reset();
          drive_requests(1'b1);
        end else begin
          req_valid = '0;
        end
      end else if ($urandom_range(999) < reset_percent) begin
        rst_n = 1'b0;
        in_reset = 1'b1;
        resets_done++;
        reset_left = $urandom_range(1, 5);
        req_valid  = '0;
      end else begin
        if (mode_period != 0 && cycle % mode_period == 0) randomize_modes();
        drive_requests(1'b0);
      end
      drive_cycle();
    end

    report();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
