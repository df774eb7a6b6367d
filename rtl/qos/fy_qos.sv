// Admission arbiter per channel with per-port regulators.
module fy_qos
  import fy_pkg::*;
#(
    parameter int unsigned NUM_PORTS = MAX_PORTS,
    parameter int unsigned RT_PORT   = MAX_PORTS   // MAX_PORTS means no real-time port
) (
    input logic clk_i,
    input logic rst_ni,
    // Only the admission enable is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input port_cfg_t [NUM_PORTS-1:0] port_cfg_i,
    input logic stop_i,
    input logic [NUM_PORTS-1:0][NUM_CHANNELS-1:0] req_valid_i,
    output logic [NUM_PORTS-1:0][NUM_CHANNELS-1:0] req_ready_o,
    input mem_req_t [NUM_PORTS-1:0][NUM_CHANNELS-1:0] req_i,
    input logic [NUM_CHANNELS-1:0] space_gen_i,
    input logic [NUM_CHANNELS-1:0] space_rt_i,
    input logic [NUM_CHANNELS-1:0] spare_gen_i,  // space with the margin left free
    input logic [NUM_CHANNELS-1:0] spare_rt_i,
    output logic [NUM_CHANNELS-1:0] adm_valid_o,
    output mem_req_t [NUM_CHANNELS-1:0] adm_o,
    output logic [NUM_CHANNELS-1:0] adm_in_budget_o,
    output logic [NUM_CHANNELS-1:0] rt_wait_o  // real-time port offers a request within budget
);

  `include "fy_assert.svh"

  // REGISTERED CONFIGURATION
  // Starvation bounds reset to the largest value, so no request counts as
  // starved before the configuration has been loaded.
  logic                       admit_q;
  logic [NUM_PORTS-1:0][ 7:0] weight_q;
  logic [NUM_PORTS-1:0][ 7:0] weight_m1_q;
  logic [NUM_PORTS-1:0][15:0] starve_m1_q;
  logic [NUM_PORTS-1:0][ 7:0] weight_d;
  logic [NUM_PORTS-1:0][ 7:0] weight_m1_d;
  logic [NUM_PORTS-1:0][15:0] starve_m1_d;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_cfg
    assign weight_d[p] = (port_cfg_i[p].weight == '0) ? 8'd1 : port_cfg_i[p].weight;
    assign weight_m1_d[p] = weight_d[p] - 8'd1;
    assign starve_m1_d[p] = (port_cfg_i[p].starve_bound == '0) ? '0 :
        port_cfg_i[p].starve_bound - 16'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_q     <= 1'b0;
      weight_q    <= {NUM_PORTS{8'd1}};
      weight_m1_q <= '0;
      starve_m1_q <= '1;
    end else begin
      admit_q     <= cfg_i.admit_en;
      weight_q    <= weight_d;
      weight_m1_q <= weight_m1_d;
      starve_m1_q <= starve_m1_d;
    end
  end

  // REGULATORS
  logic [NUM_PORTS-1:0] in_budget;
  logic [NUM_PORTS-1:0][NUM_CHANNELS-1:0] grant;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bucket
    logic [1:0] cost;

    always_comb begin
      cost = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        cost += 2'(grant[p][c]);
      end
    end

    fy_qos_bucket u_bucket (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .rate_i     (port_cfg_i[p].rate),
        .burst_i    (port_cfg_i[p].burst),
        .cost_i     (cost),
        .in_budget_o(in_budget[p])
    );
  end

  // CHANNEL ARBITERS
  logic open;

  assign open = admit_q && !stop_i;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic     [NUM_PORTS-1:0] valid;
    logic     [NUM_PORTS-1:0] channel_grant;
    mem_req_t [NUM_PORTS-1:0] channel_req;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign valid[p] = req_valid_i[p][c];
      assign channel_req[p] = req_i[p][c];
      assign grant[p][c] = channel_grant[p];
    end

    fy_qos_arb #(
        .NUM_PORTS(NUM_PORTS),
        .RT_PORT  (RT_PORT)
    ) u_arb (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .open_i         (open),
        .weight_i       (weight_q),
        .weight_m1_i    (weight_m1_q),
        .starve_m1_i    (starve_m1_q),
        .in_budget_i    (in_budget),
        .req_valid_i    (valid),
        .grant_o        (channel_grant),
        .req_i          (channel_req),
        .space_gen_i    (space_gen_i[c]),
        .space_rt_i     (space_rt_i[c]),
        .spare_gen_i    (spare_gen_i[c]),
        .spare_rt_i     (spare_rt_i[c]),
        .adm_valid_o    (adm_valid_o[c]),
        .adm_o          (adm_o[c]),
        .adm_in_budget_o(adm_in_budget_o[c])
    );
  end

  assign req_ready_o = grant;

  // REAL-TIME REQUESTS WITHIN BUDGET
  if (RT_PORT < NUM_PORTS) begin : g_rt_wait
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      assign rt_wait_o[c] = req_valid_i[RT_PORT][c] && in_budget[RT_PORT];
    end
  end else begin : g_no_rt_wait
    assign rt_wait_o = '0;
  end

  // ASSERTIONS
  `FY_ASSERT(a_closed_no_grant, !open |-> grant == '0, clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_ready_known, req_ready_o, clk_i, rst_ni)
  `FY_ASSERT_KNOWN(a_adm_valid_known, adm_valid_o, clk_i, rst_ni)

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel_assert
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_assert
      if (p == RT_PORT) begin : g_rt
        `FY_ASSERT(a_grant_space, grant[p][c] |-> space_rt_i[c], clk_i, rst_ni)
      end else begin : g_gen
        `FY_ASSERT(a_grant_space, grant[p][c] |-> space_gen_i[c], clk_i, rst_ni)
      end
      `FY_ASSERT(a_grant_port_id, grant[p][c] |-> req_i[p][c].port == PORT_W'(p), clk_i, rst_ni)
    end
  end

endmodule
