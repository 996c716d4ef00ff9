// =============================================================================
// opw_bsort_net_lo.sv : First three levels of the bitonic network
// =============================================================================

module opw_bsort_net_lo
  import opw_bsort_pkg::*;
#(
    parameter type T   = entry_t,
    parameter type Tag = pass_e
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

  localparam int unsigned FirstStage = 0;
  localparam int unsigned Stages = 6;

  T     [NetWays-1:0] level      [Stages+1];
  logic               level_valid[Stages+1];
  Tag                 level_tag  [Stages+1];

  // ===========================================================================
  // Input register
  // ===========================================================================

  // Inputs are registered first, because callers select among several
  // sources and the first compare would not fit behind that multiplexer
  logic               in_valid_q;
  Tag                 in_tag_q;
  T     [NetWays-1:0] in_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_tag_q   <= Tag'(0);
    end else begin
      in_valid_q <= in_valid_i && !flush_i;
      if (in_valid_i) in_tag_q <= in_tag_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q <= in_data_i;
  end

  assign level[0]       = in_data_q;
  assign level_valid[0] = in_valid_q;
  assign level_tag[0]   = in_tag_q;

  // ===========================================================================
  // Stages
  // ===========================================================================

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

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Every block of eight leaves the first three levels sorted, alternately
  // ascending and descending
  for (genvar i = 1; i < NetWays; i++) begin : g_blocks
    if (i % 8 != 0) begin : g_inner
      localparam bit Ascending = ((i & 8) == 0);
      blocks_sorted :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          out_valid_o |-> (out_data_o[i-1] <= out_data_o[i]) == Ascending ||
          out_data_o[i-1] == out_data_o[i]);
    end
  end
`endif

endmodule
