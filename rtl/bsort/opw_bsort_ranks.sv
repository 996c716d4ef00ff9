// =============================================================================
// opw_bsort_ranks.sv : Chain of registered compare-exchange stages
// =============================================================================

module opw_bsort_ranks
  import opw_bsort_pkg::*;
#(
    parameter type         T          = entry_t,
    parameter type         Tag        = net_tag_t,
    parameter int unsigned FirstStage = 0,
    parameter int unsigned Stages     = 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               in_valid_i,
    input  Tag                 in_tag_i,
    input  T     [NetWays-1:0] in_data_i,
    output logic               out_valid_o,
    output Tag                 out_tag_o,
    output T     [NetWays-1:0] out_data_o
);

  T     [NetWays-1:0] level      [Stages+1];
  logic               level_valid[Stages+1];
  Tag                 level_tag  [Stages+1];

  assign level[0]       = in_data_i;
  assign level_valid[0] = in_valid_i;
  assign level_tag[0]   = in_tag_i;

  for (genvar s = 0; s < Stages; s++) begin : g_stage
    opw_bsort_stage #(
        .T       (T),
        .Tag     (Tag),
        .Block   (stage_block(FirstStage + s)),
        .Distance(stage_distance(FirstStage + s))
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (level_valid[s]),
        .in_tag_i   (level_tag[s]),
        .in_data_i  (level[s]),
        .out_valid_o(level_valid[s+1]),
        .out_tag_o  (level_tag[s+1]),
        .out_data_o (level[s+1])
    );
  end

  assign out_valid_o = level_valid[Stages];
  assign out_tag_o   = level_tag[Stages];
  assign out_data_o  = level[Stages];

endmodule
