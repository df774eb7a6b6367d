// Table lock requests from cclk and the locked table copy back to cclk.
module fy_regs_table_cdc
  import fy_pkg::*;
(
    // PCLK SIDE
    input  logic                    pclk_i,
    input  logic                    prst_ni,
    input  timing_t    [NUM_SP-1:0] timing_i,
    input  mrw_table_t [NUM_SP-1:0] mrw_i,
    input  logic                    hold_i,          // first configuration copy still pending
    output logic       [NUM_SP-1:0] protect_o,       // tables refused to APB writes
    output logic                    resend_o,        // cclk side was reset
    output logic                    busy_o,
    // CCLK SIDE
    input  logic                    cclk_i,
    input  logic                    crst_ni,
    input  logic                    table_req_i,
    input  logic       [  SP_W-1:0] table_sp_i,
    input  logic                    init_done_i,
    input  logic       [  SP_W-1:0] active_sp_i,
    output logic                    table_valid_o,
    output timing_t                 table_timing_o,
    output mrw_table_t              table_mrw_o
);

  `include "fy_assert.svh"

  // State that pclk needs for its lock rules, sent whenever it changes.
  typedef struct packed {
    logic            req;
    logic [SP_W-1:0] sp;
    logic            seq;        // toggles on every new request
    logic            init_done;
    logic [SP_W-1:0] active_sp;
  } lock_msg_t;

  typedef struct packed {
    logic      fresh;  // first message after a cclk reset
    lock_msg_t lock;
  } lock_word_t;

  typedef struct packed {
    logic       seq;
    timing_t    timing;
    mrw_table_t mrw;
  } table_word_t;

  // CCLK REQUEST SIDE
  logic      req_q;
  logic      seq_q;
  logic      seq_now;
  lock_msg_t msg;
  lock_msg_t sent_q;
  logic      fresh_q;
  logic      inflight_q;
  logic      msg_ready;
  logic      msg_valid;
  logic      msg_accept;

  assign seq_now = seq_q ^ (table_req_i && !req_q);

  always_comb begin
    msg           = '0;
    msg.req       = table_req_i;
    msg.sp        = table_sp_i;
    msg.seq       = seq_now;
    msg.init_done = init_done_i;
    msg.active_sp = active_sp_i;
  end

  // The first message after a cclk reset is sent even when it matches the
  // reset value of the last one sent, so pclk drops locks held before the reset.
  assign msg_valid  = (fresh_q && !inflight_q) || (msg != sent_q);
  assign msg_accept = msg_valid && msg_ready;

  always_ff @(posedge cclk_i or negedge crst_ni) begin
    if (!crst_ni) begin
      req_q      <= 1'b0;
      seq_q      <= 1'b0;
      sent_q     <= '0;
      fresh_q    <= 1'b1;
      inflight_q <= 1'b0;
    end else begin
      req_q      <= table_req_i;
      seq_q      <= seq_now;
      inflight_q <= msg_accept || (inflight_q && !msg_ready);
      if (msg_accept) begin
        sent_q <= msg;
      end
      if (inflight_q && msg_ready) begin
        fresh_q <= 1'b0;
      end
    end
  end

  lock_word_t lock_word;
  logic       lock_valid;

  fy_cdc_handshake #(
      .WIDTH($bits(lock_word_t))
  ) u_lock_handshake (
      .src_clk_i  (cclk_i),
      .src_rst_ni (crst_ni),
      .src_valid_i(msg_valid),
      .src_ready_o(msg_ready),
      .src_data_i ({fresh_q && !inflight_q, msg}),
      .dst_clk_i  (pclk_i),
      .dst_rst_ni (prst_ni),
      .dst_valid_o(lock_valid),
      .dst_data_o (lock_word)
  );

  // PCLK LOCK AND COPY SIDE
  lock_msg_t desired_q;
  logic      served_q;
  logic      served_seq_q;
  logic      send_pending;
  logic      copy_valid;
  logic      copy_ready;
  logic      copy_accept;
  logic      copy_inflight_q;

  // No copy leaves in the cycle a lock message lands, so every copy is taken
  // from the request state that pclk holds after that message.
  assign send_pending = desired_q.req && (!served_q || (served_seq_q != desired_q.seq));
  assign copy_valid   = send_pending && !hold_i && !lock_valid;
  assign copy_accept  = copy_valid && copy_ready;

  // The cclk sequence number restarts at zero after a cclk reset, so the first
  // request after it can carry the number of the last one served before. The
  // fresh message therefore clears the served state, or that request would
  // never get its copy.
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      desired_q       <= '0;
      served_q        <= 1'b0;
      served_seq_q    <= 1'b0;
      copy_inflight_q <= 1'b0;
    end else begin
      if (lock_valid) begin
        desired_q <= lock_word.lock;
      end
      if (lock_valid && lock_word.fresh) begin
        served_q     <= 1'b0;
        served_seq_q <= 1'b0;
      end else if (copy_accept) begin
        served_q     <= 1'b1;
        served_seq_q <= desired_q.seq;
      end
      copy_inflight_q <= copy_accept || (copy_inflight_q && !copy_ready);
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SP; s++) begin
      protect_o[s] = (desired_q.req && (desired_q.sp == SP_W'(s)))
          || (desired_q.init_done && (desired_q.active_sp == SP_W'(s)));
    end
  end

  assign resend_o = lock_valid && lock_word.fresh;
  assign busy_o   = send_pending || copy_inflight_q;

  table_word_t copy_word;
  table_word_t ret_word;
  logic        ret_valid;

  always_comb begin
    copy_word        = '0;
    copy_word.seq    = desired_q.seq;
    copy_word.timing = timing_i[0];
    copy_word.mrw    = mrw_i[0];
    for (int unsigned s = 1; s < NUM_SP; s++) begin
      if (desired_q.sp == SP_W'(s)) begin
        copy_word.timing = timing_i[s];
        copy_word.mrw    = mrw_i[s];
      end
    end
  end

  fy_cdc_handshake #(
      .WIDTH($bits(table_word_t))
  ) u_table_handshake (
      .src_clk_i  (pclk_i),
      .src_rst_ni (prst_ni),
      .src_valid_i(copy_valid),
      .src_ready_o(copy_ready),
      .src_data_i (copy_word),
      .dst_clk_i  (cclk_i),
      .dst_rst_ni (crst_ni),
      .dst_valid_o(ret_valid),
      .dst_data_o (ret_word)
  );

  // CCLK RETURN SIDE
  // A copy is taken only for the request still raised, so a late copy of an
  // earlier request is dropped.
  assign table_valid_o  = ret_valid && table_req_i && (ret_word.seq == seq_q);
  assign table_timing_o = ret_word.timing;
  assign table_mrw_o    = ret_word.mrw;

  // ASSERTIONS
  `FY_ASSERT(a_sp_stable, table_req_i && req_q |-> $stable(table_sp_i), cclk_i, crst_ni)
  `FY_ASSERT(a_sp_valid, table_req_i |-> table_sp_i < SP_W'(NUM_SP), cclk_i, crst_ni)
  `FY_ASSERT_KNOWN(a_table_valid_known, table_valid_o, cclk_i, crst_ni)

endmodule
