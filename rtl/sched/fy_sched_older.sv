// For every queue entry, whether an older entry belongs to a given set. Stage
// one uses one instance per set, so each 48-by-48 reduction is a module of
// its own and the synthesis flow maps each alone.
module fy_sched_older
  import fy_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH
) (
    input  logic [DEPTH-1:0][DEPTH-1:0] older_i,  // older_i[i][j]: entry j is older than i
    input  logic [DEPTH-1:0]            set_i,
    output logic [DEPTH-1:0]            any_o
);

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      any_o[i] = |(older_i[i] & set_i);
    end
  end

endmodule
