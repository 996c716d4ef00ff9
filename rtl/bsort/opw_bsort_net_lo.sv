// =============================================================================
// opw_bsort_net_lo.sv : First five stages of the bitonic network
// =============================================================================

module opw_bsort_net_lo
  import opw_bsort_pkg::*;
#(
    parameter type T   = entry_t,
    parameter type Tag = net_tag_t
) (
    input  logic               clk_i,
    input  logic               rst_sync_ni,
    input  logic               flush_next_i,
    input  logic               in_valid_i,
    input  Tag                 in_tag_i,
    input  T     [NetWays-1:0] in_data_i,
    output logic               out_valid_o,
    output Tag                 out_tag_o,
    output T     [NetWays-1:0] out_data_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  logic flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_i <= 1'b0;
    else flush_i <= flush_next_i;
  end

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

  // ===========================================================================
  // Stages
  // ===========================================================================

  opw_bsort_ranks #(
      .T         (T),
      .Tag       (Tag),
      .FirstStage(0),
      .Stages    (LoStages)
  ) u_ranks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_q),
      .in_tag_i   (in_tag_q),
      .in_data_i  (in_data_q),
      .out_valid_o(out_valid_o),
      .out_tag_o  (out_tag_o),
      .out_data_o (out_data_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Every block of four leaves the first two levels (three stages) sorted,
  // alternately ascending and descending
  for (genvar i = 1; i < NetWays; i++) begin : g_blocks
    if (i % 4 != 0) begin : g_inner
      localparam bit Ascending = ((i & 4) == 0);
      blocks_sorted :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          u_ranks.level_valid[3] |-> (u_ranks.level[3][i-1] <= u_ranks.level[3][i]) == Ascending ||
          u_ranks.level[3][i-1] == u_ranks.level[3][i]);
    end
  end
`endif

endmodule
