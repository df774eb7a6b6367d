// States and constants of the sequencer.
package fy_fsw_pkg;

  typedef enum logic [4:0] {
    S_INIT_WAIT = 5'd0,   // reset done, waiting for INIT_EN
    S_TABLE     = 5'd1,   // table copy requested
    S_RT_WAIT   = 5'd2,   // prefetch watermark of the real-time port
    S_QUIET     = 5'd3,   // admission stopped, drain or hold
    S_SETTLE    = 5'd4,   // refresh credit settle
    S_PREAB     = 5'd5,
    S_MRW       = 5'd6,   // one table entry on both channels
    S_MRW_WAIT  = 5'd7,   // delay after an entry
    S_SRE       = 5'd8,
    S_PHY_RAISE = 5'd9,
    S_PHY_ACK   = 5'd10,
    S_CLK_RAISE = 5'd11,
    S_CLK_ACK   = 5'd12,
    S_CLK_DROP  = 5'd13,
    S_PHY_DROP  = 5'd14,
    S_SRX       = 5'd15,
    S_REFAB     = 5'd16,
    S_IDLE      = 5'd17,
    S_SR_STOP   = 5'd18,  // self-refresh, clock stop request up
    S_SR_WAKE   = 5'd19,  // self-refresh, clock stop request down
    S_SR_IDLE   = 5'd20,  // self-refresh, clock stop handshake complete
    S_BUDGET    = 5'd21   // settle level and bound of the copied tables
  } fsw_state_e;

  typedef enum logic [2:0] {
    PD_ACTIVE = 3'd0,
    PD_ENTER  = 3'd1,
    PD_DOWN   = 3'd2,
    PD_EXIT   = 3'd3,
    PD_CLOSE  = 3'd4   // PREAB of banks left open
  } pd_state_e;

  typedef enum logic [1:0] {
    PHASE_INIT   = 2'd0,  // every valid entry
    PHASE_BEFORE = 2'd1,
    PHASE_AFTER  = 2'd2
  } mrw_phase_e;

  // Cycles between raising stop or hold and trusting the quiet inputs. It
  // covers the admission register and the scheduler pick pipeline, whose
  // requests and reads are not yet visible in q_empty_i and inflight_i.
  localparam int unsigned QUIET_SETTLE = 4;

endpackage
