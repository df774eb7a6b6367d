// Admission arbiter of one channel with a registered output.
module fy_qos_arb
  import fy_pkg::*;
#(
    parameter int unsigned NUM_PORTS = MAX_PORTS,
    parameter int unsigned RT_PORT   = MAX_PORTS   // MAX_PORTS means no real-time port
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // REGISTERED CONFIGURATION
    input  logic                           open_i,          // admission allowed this cycle
    input  logic     [NUM_PORTS-1:0][ 7:0] weight_i,        // zero acts as one
    input  logic     [NUM_PORTS-1:0][ 7:0] weight_m1_i,
    input  logic     [NUM_PORTS-1:0][15:0] starve_m1_i,     // bound minus one
    input  logic     [NUM_PORTS-1:0]       in_budget_i,
    // REQUESTS
    input  logic     [NUM_PORTS-1:0]       req_valid_i,
    output logic     [NUM_PORTS-1:0]       grant_o,
    input  mem_req_t [NUM_PORTS-1:0]       req_i,
    input  logic                           space_gen_i,
    input  logic                           space_rt_i,
    input  logic                           spare_gen_i,     // space with the margin left free
    input  logic                           spare_rt_i,
    // ADMITTED REQUEST
    output logic                           adm_valid_o,
    output mem_req_t                       adm_o,
    output logic                           adm_in_budget_o  // port within budget at the grant
);

  `include "fy_assert.svh"

  localparam int unsigned StarveW = 16;

  // REQUEST CLASSES
  logic [NUM_PORTS-1:0] want;
  logic [NUM_PORTS-1:0] urgent;
  logic [NUM_PORTS-1:0] starved_q;
  logic [NUM_PORTS-1:0] starved_d;
  logic [NUM_PORTS-1:0] has_deficit;
  logic [NUM_PORTS-1:0] class_starved;
  logic [NUM_PORTS-1:0] class_urgent;
  logic [NUM_PORTS-1:0] class_share;
  logic [NUM_PORTS-1:0] class_reload;
  logic [NUM_PORTS-1:0] class_over;
  logic [NUM_PORTS-1:0] class_spare;
  logic [NUM_PORTS-1:0] spare;
  logic [NUM_PORTS-1:0] candidates;
  logic                 budget_waiting;
  logic                 reload;
  logic [          7:0] deficit_q      [NUM_PORTS];
  logic [          7:0] deficit_d      [NUM_PORTS];

  // Only the real-time port is urgent at admission, whenever it is within
  // budget. Deadlines of general ports act in the queue alone, so their
  // requests share the slots by deficit.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_class
    localparam bit IsRt = (p == RT_PORT);

    logic space;

    assign space = IsRt ? space_rt_i : space_gen_i;
    assign spare[p] = IsRt ? spare_rt_i : spare_gen_i;
    assign want[p] = req_valid_i[p] && open_i && space;
    assign urgent[p] = IsRt && in_budget_i[p];
    assign has_deficit[p] = deficit_q[p] != '0;
  end

  assign class_starved = want & starved_q;
  assign class_urgent = want & urgent;
  assign class_share = want & in_budget_i & has_deficit;
  assign class_reload = want & in_budget_i;
  assign class_over = want & ~in_budget_i;
  assign class_spare = class_over & spare;

  // A port within budget that waits for queue space keeps the slot from the
  // ports over budget, so the entries that leave collect until it fits.
  assign budget_waiting = (req_valid_i & in_budget_i) != '0;

  // PRECEDENCE
  // A port over budget is granted only while the queue keeps its margin of
  // free entries, so a port within budget that arrives later finds one.
  always_comb begin
    reload = 1'b0;
    if (class_starved != '0) begin
      candidates = class_starved;
    end else if (class_urgent != '0) begin
      candidates = class_urgent;
    end else if (class_share != '0) begin
      candidates = class_share;
    end else if (class_reload != '0) begin
      candidates = class_reload;
      reload     = 1'b1;
    end else if (!budget_waiting) begin
      candidates = class_spare;
    end else begin
      candidates = '0;
    end
  end

  // ROUND-ROBIN PICK
  // The pointer is kept as a mask of the ports after the last grant.
  logic [NUM_PORTS-1:0] after_last_q;
  logic [NUM_PORTS-1:0] after_last_d;
  logic [NUM_PORTS-1:0] upper;
  logic [NUM_PORTS-1:0] pick_from;

  assign upper = candidates & after_last_q;
  assign pick_from = (upper != '0) ? upper : candidates;

  always_comb begin
    grant_o = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (pick_from[p]) begin
        grant_o = '0;
        grant_o[p] = 1'b1;
      end
    end
  end

  always_comb begin
    after_last_d = after_last_q;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (grant_o[p]) begin
        for (int q = 0; q < NUM_PORTS; q++) begin
          after_last_d[q] = q > p;
        end
      end
    end
  end

  // DEFICIT
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (reload) begin
        deficit_d[p] = grant_o[p] ? weight_m1_i[p] : weight_i[p];
      end else if (grant_o[p] && has_deficit[p]) begin
        deficit_d[p] = deficit_q[p] - 8'd1;
      end else begin
        deficit_d[p] = deficit_q[p];
      end
    end
  end

  // STARVATION
  logic [StarveW-1:0] waited_q[NUM_PORTS];
  logic [StarveW-1:0] waited_d[NUM_PORTS];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (req_valid_i[p] && !grant_o[p]) begin
        waited_d[p]  = (waited_q[p] == '1) ? waited_q[p] : waited_q[p] + StarveW'(1);
        starved_d[p] = waited_q[p] >= starve_m1_i[p];
      end else begin
        waited_d[p]  = '0;
        starved_d[p] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_last_q <= '0;
      starved_q    <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        deficit_q[p] <= '0;
        waited_q[p]  <= '0;
      end
    end else begin
      after_last_q <= after_last_d;
      starved_q    <= starved_d;
      for (int p = 0; p < NUM_PORTS; p++) begin
        deficit_q[p] <= deficit_d[p];
        waited_q[p]  <= waited_d[p];
      end
    end
  end

  // OUTPUT REGISTER
  mem_req_t                    selected;
  logic                        adm_valid_q;
  logic                        adm_in_budget_q;
  logic                        adm_write_q;
  logic     [      PORT_W-1:0] adm_port_q;
  logic     [BURST_ADDR_W-1:0] adm_baddr_q;
  logic     [  ROB_SLOT_W-1:0] adm_slot_q;
  logic     [  DEADLINE_W-1:0] adm_deadline_q;
  logic     [  AXI_STRB_W-1:0] adm_strb_q;
  logic     [  AXI_DATA_W-1:0] adm_data_q;

  always_comb begin
    selected = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      selected |= {$bits(mem_req_t) {grant_o[p]}} & req_i[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_valid_q     <= 1'b0;
      adm_in_budget_q <= 1'b0;
      adm_write_q     <= 1'b0;
      adm_port_q      <= '0;
      adm_baddr_q     <= '0;
      adm_slot_q      <= '0;
      adm_deadline_q  <= '0;
    end else begin
      adm_valid_q <= grant_o != '0;
      if (grant_o != '0) begin
        adm_in_budget_q <= (grant_o & in_budget_i) != '0;
        adm_write_q     <= selected.write;
        adm_port_q      <= selected.port;
        adm_baddr_q     <= selected.baddr;
        adm_slot_q      <= selected.slot;
        adm_deadline_q  <= selected.deadline;
      end
    end
  end

  // Write data is not reset because it is only read with a valid request.
  always_ff @(posedge clk_i) begin
    if (grant_o != '0) begin
      adm_strb_q <= selected.strb;
      adm_data_q <= selected.data;
    end
  end

  assign adm_valid_o     = adm_valid_q;
  assign adm_in_budget_o = adm_in_budget_q;
  assign adm_o.write     = adm_write_q;
  assign adm_o.port      = adm_port_q;
  assign adm_o.baddr     = adm_baddr_q;
  assign adm_o.slot      = adm_slot_q;
  assign adm_o.deadline  = adm_deadline_q;
  assign adm_o.strb      = adm_strb_q;
  assign adm_o.data      = adm_data_q;

  // ASSERTIONS
  `FY_ASSERT(a_one_grant, $onehot0(grant_o), clk_i, rst_ni)
  `FY_ASSERT(a_grant_wanted, (grant_o & ~want) == '0, clk_i, rst_ni)
  `FY_ASSERT(a_no_idle_slot_lost, (class_spare != '0) && !budget_waiting |-> grant_o != '0, clk_i,
             rst_ni)
  `FY_ASSERT(a_over_grant_margin, (grant_o & class_over & ~class_starved & ~spare) == '0, clk_i,
             rst_ni)
  `FY_ASSERT(a_spare_has_space, (!spare_gen_i || space_gen_i) && (!spare_rt_i || space_rt_i),
             clk_i, rst_ni)
  `FY_ASSERT(a_budget_slot_used, (want & (in_budget_i | starved_q)) != '0 |-> grant_o != '0, clk_i,
             rst_ni)
  `FY_ASSERT(a_over_grant_idle, (grant_o & class_over & ~class_starved) != '0 |-> !budget_waiting,
             clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_grant_known, grant_o, clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_adm_valid_known, adm_valid_q, clk_i, rst_ni)
  `FY_ASSERT(a_over_grant_no_budget, (grant_o & class_over) != '0 |=> !adm_in_budget_o, clk_i,
             rst_ni)
  `FY_ASSERT(a_budget_grant_kept,
             (grant_o & (class_urgent | class_reload)) != '0 |=> adm_in_budget_o, clk_i, rst_ni)

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_assert
    `FY_ASSERT(a_waiting_request_stable,
               req_valid_i[p] && !grant_o[p] |=> !req_valid_i[p] || $stable(req_i[p]), clk_i,
               rst_ni)
    `FY_ASSERT(a_starved_waited, starved_q[p] |-> waited_q[p] != '0, clk_i, rst_ni)
  end

  // The real-time port within budget goes first after starved ports, and no
  // general deadline takes a slot from a port that holds deficit.
  localparam bit HasRtPort = RT_PORT < NUM_PORTS;

  logic rt_first;

  if (HasRtPort) begin : g_rt_first
    assign rt_first = want[RT_PORT] && in_budget_i[RT_PORT];

    `FY_ASSERT(a_rt_budget_first, rt_first && (class_starved == '0) |-> grant_o[RT_PORT], clk_i,
               rst_ni)
  end else begin : g_no_rt_first
    assign rt_first = 1'b0;
  end

  `FY_ASSERT(
      a_share_before_deadline,
      (class_share != '0) && (class_starved == '0) && !rt_first |-> (grant_o & class_share) != '0,
      clk_i, rst_ni)

endmodule
