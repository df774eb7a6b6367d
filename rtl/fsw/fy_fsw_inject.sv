// Command of the sequencer to both channels and the next MRW table entry.
module fy_fsw_inject
  import fy_pkg::*;
  import fy_fsw_pkg::*;
(
    input  logic                          clk_i,        // assertions only
    input  logic                          rst_ni,
    input  fsw_state_e                    state_i,
    input  mrw_phase_e                    phase_i,
    input  logic                          init_i,
    input  mrw_table_t                    mrw_i,
    input  logic       [   MRW_IDX_W-1:0] mrw_index_i,
    input  logic       [NUM_CHANNELS-1:0] inj_done_i,   // channels that took the command
    input  logic       [NUM_CHANNELS-1:0] inj_ready_i,
    output logic                          inject_o,
    output logic       [NUM_CHANNELS-1:0] inj_valid_o,
    output logic                          inj_all_o,
    output phy_cmd_t                      inj_cmd_o,
    output logic                          found_o,
    output logic       [   MRW_IDX_W-1:0] index_o
);

  `include "fy_assert.svh"

  // COMMAND
  always_comb begin
    inject_o  = 1'b1;
    inj_cmd_o = '0;
    unique case (state_i)
      S_PREAB: inj_cmd_o.cmd = CMD_PREAB;
      S_MRW: begin
        inj_cmd_o.cmd     = CMD_MRW;
        inj_cmd_o.mr_addr = mrw_i[mrw_index_i].addr;
        inj_cmd_o.mr_data = mrw_i[mrw_index_i].data;
      end
      S_SRE:   inj_cmd_o.cmd = CMD_SRE;
      S_SRX:   inj_cmd_o.cmd = CMD_SRX;
      S_REFAB: inj_cmd_o.cmd = CMD_REFAB;
      default: begin
        inject_o      = 1'b0;
        inj_cmd_o.cmd = CMD_NOP;
      end
    endcase
  end

  assign inj_valid_o = {NUM_CHANNELS{inject_o}} & ~inj_done_i;
  assign inj_all_o   = &(inj_done_i | (inj_ready_i & inj_valid_o));

  // MRW ENTRY SEARCH
  // Invalid entries and those of the other phase cost no cycle, so the
  // search looks at every entry at once.
  mrw_phase_e                   search_phase;
  logic       [    MRW_IDX_W:0] search_start;
  logic       [MRW_ENTRIES-1:0] match;

  always_comb begin
    search_phase = phase_i;
    search_start = '0;
    unique case (state_i)
      S_PREAB: search_phase = PHASE_BEFORE;
      S_SRX: search_phase = PHASE_AFTER;
      S_PHY_DROP: search_phase = init_i ? PHASE_INIT : PHASE_AFTER;
      S_MRW, S_MRW_WAIT: search_start = {1'b0, mrw_index_i} + 1'b1;
      default: search_phase = phase_i;
    endcase
  end

  always_comb begin
    for (int i = 0; i < MRW_ENTRIES; i++) begin
      match[i] = ((MRW_IDX_W + 1)'(i) >= search_start) && mrw_i[i].valid
          && ((search_phase == PHASE_INIT) || (mrw_i[i].after == (search_phase == PHASE_AFTER)));
    end
  end

  always_comb begin
    found_o = 1'b0;
    index_o = '0;
    for (int i = MRW_ENTRIES - 1; i >= 0; i--) begin
      if (match[i]) begin
        found_o = 1'b1;
        index_o = MRW_IDX_W'(i);
      end
    end
  end

  // ASSERTIONS
  `FY_ASSERT(a_inject_command, inject_o |-> inj_cmd_o.cmd != CMD_NOP, clk_i, rst_ni)
  `FY_ASSERT(a_found_matches, found_o |-> match[index_o], clk_i, rst_ni)
  `FY_ASSERT(a_none_before, found_o |-> ((match & ((MRW_ENTRIES'(1) << index_o) - 1'b1)) == '0),
             clk_i, rst_ni)
  `FY_ASSERT(a_found_any, found_o == (match != '0), clk_i, rst_ni)

endmodule
