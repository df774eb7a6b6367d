class fy_phy_model;

  typedef enum {
    HS_IDLE,
    HS_RISE,
    HS_ACKED,
    HS_FALL
  } handshake_e;

  string name;
  virtual fy_phy_if vif;
  fy_device dev;
  fy_dev_cfg cfg;

  int unsigned ack_delay_cycles = 4;

  // RESULTS
  longint unsigned n_returned = 0;  // bursts driven on rd_valid
  longint unsigned n_errors = 0;  // of which with rd_err
  int unsigned n_requests = 0;

  longint unsigned error_at[$];  // return numbers that get rd_err
  handshake_e state = HS_IDLE;
  int unsigned wait_cycles = 0;
  phy_req_e req_type_seen;
  logic [1:0] req_sp_seen;

  function new(string name, virtual fy_phy_if vif, fy_device dev, fy_dev_cfg cfg);
    this.name = name;
    this.vif  = vif;
    this.dev  = dev;
    this.cfg  = cfg;
  endfunction

  // The burst returned nth_read_from_now places later (1 is the next one)
  // carries rd_err.
  task inject_error(int nth_read_from_now);
    if (nth_read_from_now < 1) nth_read_from_now = 1;
    error_at.push_back(n_returned + longint'(nth_read_from_now));
  endtask

  // MAIN LOOP
  // Everything is driven just after the device has taken the edge, so a burst
  // due in cycle n is driven at the edge of cycle n - 1.
  task run();
    vif.rd_valid <= 1'b0;
    vif.rd_data  <= '0;
    vif.rd_err   <= 1'b0;
    vif.ack      <= 1'b0;
    forever begin
      @(dev.edge_done);
      drive_read();
      handshake();
    end
  endtask

  // READ DATA
  function void drive_read();
    bit err = 1'b0;
    fy_device::read_burst_t burst;

    while (dev.rd_pipe.size() != 0 && dev.rd_pipe[0].due <= dev.cycle) begin
      burst = dev.rd_pipe.pop_front();
      dev.flag("phy_late", $sformatf("read burst due in cycle %0d dropped", burst.due));
    end

    if (dev.rd_pipe.size() == 0 || dev.rd_pipe[0].due != dev.cycle + 1) begin
      vif.rd_valid <= 1'b0;
      vif.rd_err   <= 1'b0;
      return;
    end

    burst = dev.rd_pipe.pop_front();
    n_returned++;
    foreach (error_at[i]) begin
      if (error_at[i] == n_returned) begin
        err = 1'b1;
        error_at.delete(i);
        break;
      end
    end
    if (cfg.err_rate_ppm != 0 && $urandom_range(999_999) < cfg.err_rate_ppm) err = 1'b1;
    if (err) n_errors++;

    vif.rd_valid <= 1'b1;
    vif.rd_err   <= err;
    vif.rd_data  <= err ? ~burst.data : burst.data;
  endfunction

  // FOUR-PHASE REQUEST
  function void handshake();
    dev.cmd_text = "PHY request";

    if (state != HS_IDLE && (vif.req_type !== req_type_seen || vif.req_sp !== req_sp_seen)) begin
      dev.flag("phy_protocol", "request data changed before the acknowledge fell");
      req_type_seen = vif.req_type;
      req_sp_seen   = vif.req_sp;
    end

    case (state)
      HS_IDLE: begin
        if (vif.req === 1'b1) begin
          req_type_seen = vif.req_type;
          req_sp_seen   = vif.req_sp;
          n_requests++;
          if (req_type_seen == PHY_REQ_FREQ && !dev.self_refresh) begin
            dev.flag("phy_freq_outside_sr", "frequency request outside self-refresh");
          end
          wait_cycles = 0;
          state = HS_RISE;
        end
      end

      HS_RISE: begin
        wait_cycles++;
        if (vif.req !== 1'b1) begin
          if (!dev.controller_in_reset) begin
            dev.flag("phy_protocol", "request fell before the acknowledge");
          end
          state = HS_IDLE;
        end else if (wait_cycles >= ack_delay_cycles) begin
          if (req_type_seen == PHY_REQ_INIT) dev.init_reset();
          vif.ack <= 1'b1;
          state = HS_ACKED;
        end
      end

      HS_ACKED: begin
        if (vif.req !== 1'b1) begin
          wait_cycles = 0;
          state = HS_FALL;
        end
      end

      HS_FALL: begin
        wait_cycles++;
        if (vif.req === 1'b1) begin
          dev.flag("phy_protocol", "request rose while the acknowledge was high");
        end
        if (wait_cycles >= ack_delay_cycles) begin
          if (dev.cvif.cur_sp !== req_sp_seen && !dev.controller_in_reset) begin
            dev.flag("phy_sp", $sformatf(
                     "cclk at SP%0d, request for SP%0d", dev.cvif.cur_sp, req_sp_seen));
          end
          vif.ack <= 1'b0;
          state = HS_IDLE;
        end
      end

      default: state = HS_IDLE;
    endcase
  endfunction

endclass
