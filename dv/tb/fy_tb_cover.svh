  // COVERGROUPS
  // Included at the end of tb_top. Verilator ignores binsof and returns 0
  // from get_coverage(), so every cross here is plain and make coverage reads
  // the bins from the coverage data files. The self-test build defines
  // FY_STAND_IN, because its stand-in top has none of the core signals, and
  // the netlist build defines FY_GLS, because synthesis renames them.
`ifndef FY_STAND_IN
`ifndef FY_GLS

  // SET-POINT SWITCHES
  // Sampled on the cclk edge that changes the set point, with the mode the
  // switch ran in. The pair code is from * 4 + to. Nothing is sampled before
  // the first edge after a controller reset, so neither random initial
  // values nor the return of cur_sp to its reset value count as a switch.
  logic [1:0] cover_sp_q;
  logic       cover_sp_valid_q;
  logic [3:0] cover_sp_pair;
  logic       cover_drain;

  always_ff @(posedge clk_if.cclk or negedge rst_if.cresetn) begin
    if (!rst_if.cresetn) begin
      cover_sp_q       <= '0;
      cover_sp_valid_q <= 1'b0;
    end else begin
      cover_sp_q       <= u_dut.u_core.cur_sp;
      cover_sp_valid_q <= 1'b1;
    end
  end

  assign cover_sp_pair = {cover_sp_q, u_dut.u_core.cur_sp};
  assign cover_drain   = u_dut.u_core.cfg.drain_mode;

  covergroup cg_switch @(posedge clk_if.cclk iff (cover_sp_valid_q &&
                                                  u_dut.u_core.cur_sp != cover_sp_q));
    cp_pair: coverpoint cover_sp_pair {
      bins sp0_to_sp1 = {4'b0001};
      bins sp0_to_sp2 = {4'b0010};
      bins sp1_to_sp0 = {4'b0100};
      bins sp1_to_sp2 = {4'b0110};
      bins sp2_to_sp0 = {4'b1000};
      bins sp2_to_sp1 = {4'b1001};
    }
    cp_mode: coverpoint cover_drain {
      bins hold = {1'b0};
      bins drain = {1'b1};
    }
    x_pair_mode: cross cp_pair, cp_mode;
  endgroup

  cg_switch cover_switch = new();

  // POWER STATES
  // Sampled on every port 0 clock edge, because cclk stops in self-refresh.
  // Power-down counts when either channel is down.
  typedef enum logic [1:0] {
    COVER_ACTIVE       = 2'd0,
    COVER_POWER_DOWN   = 2'd1,
    COVER_SELF_REFRESH = 2'd2,
    COVER_CLOCK_STOP   = 2'd3
  } cover_power_e;

  cover_power_e cover_power;
  cover_power_e cover_power_q;
  logic         cover_power_valid_q;
  logic [3:0]   cover_power_move;  // from and to state

  always_comb begin
    if (u_dut.u_core.self_refresh_state) begin
      cover_power = clk_if.running ? COVER_SELF_REFRESH : COVER_CLOCK_STOP;
    end else if (u_dut.u_core.power_down != '0) begin
      cover_power = COVER_POWER_DOWN;
    end else begin
      cover_power = COVER_ACTIVE;
    end
  end

  // Starts from the controller reset, as the set-point sample above
  always_ff @(posedge aclk[0] or negedge rst_if.cresetn) begin
    if (!rst_if.cresetn) begin
      cover_power_q       <= COVER_ACTIVE;
      cover_power_valid_q <= 1'b0;
    end else begin
      cover_power_q       <= cover_power;
      cover_power_valid_q <= 1'b1;
    end
  end

  assign cover_power_move = {cover_power_q, cover_power};

  covergroup cg_power @(posedge aclk[0] iff (cover_power_valid_q && cover_power != cover_power_q));
    cp_move: coverpoint cover_power_move {
      bins active_to_power_down = {4'b0001};
      bins power_down_to_active = {4'b0100};
      bins active_to_self_refresh = {4'b0010};
      bins self_refresh_to_clock_stop = {4'b1011};
      bins clock_stop_to_self_refresh = {4'b1110};
      bins self_refresh_to_active = {4'b1000};
    }
  endgroup

  cg_power cover_power_states = new();

  // PORT HANDSHAKES WHILE CCLK IS STOPPED
  logic [MAX_PORTS-1:0] cover_aw_hs;
  logic [MAX_PORTS-1:0] cover_w_hs;
  logic [MAX_PORTS-1:0] cover_ar_hs;

  assign cover_aw_hs = {axi_if3.awvalid && axi_if3.awready, axi_if2.awvalid && axi_if2.awready,
                        axi_if1.awvalid && axi_if1.awready, axi_if0.awvalid && axi_if0.awready};
  assign cover_w_hs = {axi_if3.wvalid && axi_if3.wready, axi_if2.wvalid && axi_if2.wready,
                       axi_if1.wvalid && axi_if1.wready, axi_if0.wvalid && axi_if0.wready};
  assign cover_ar_hs = {axi_if3.arvalid && axi_if3.arready, axi_if2.arvalid && axi_if2.arready,
                        axi_if1.arvalid && axi_if1.arready, axi_if0.arvalid && axi_if0.arready};

  for (genvar p = 0; p < NumPorts; p++) begin : g_cover_port
    logic [1:0] port_index;
    logic [2:0] stopped_hs;

    assign port_index = 2'(p);
    assign stopped_hs = clk_if.running ? 3'b000 : {cover_ar_hs[p], cover_w_hs[p], cover_aw_hs[p]};

    covergroup cg_stopped_hs @(posedge aclk[p] iff (stopped_hs != '0));
      cp_port: coverpoint port_index {
        bins port0 = {2'd0};
        bins port1 = {2'd1};
        bins port2 = {2'd2};
        bins port3 = {2'd3};
      }
      cp_aw: coverpoint stopped_hs[0] {bins handshake = {1'b1};}
      cp_w: coverpoint stopped_hs[1] {bins handshake = {1'b1};}
      cp_ar: coverpoint stopped_hs[2] {bins handshake = {1'b1};}
      x_port_aw: cross cp_port, cp_aw;
      x_port_w: cross cp_port, cp_w;
      x_port_ar: cross cp_port, cp_ar;
    endgroup

    cg_stopped_hs cover_stopped_hs = new();
  end
`endif
`endif
