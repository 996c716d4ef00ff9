// =============================================================================
// opw_bsort_net_hi.sv : Last five stages of the bitonic network
// =============================================================================

module opw_bsort_net_hi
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

  opw_bsort_ranks #(
      .T         (T),
      .Tag       (Tag),
      .FirstStage(LoStages),
      .Stages    (NetStages - LoStages)
  ) u_ranks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_tag_i   (in_tag_i),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_tag_o  (out_tag_o),
      .out_data_o (out_data_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Every block of eight leaves the first three levels, which end with the
  // first stage here, sorted alternately ascending and descending
  for (genvar i = 1; i < NetWays; i++) begin : g_blocks
    if (i % 8 != 0) begin : g_inner
      localparam bit Ascending = ((i & 8) == 0);
      blocks_sorted :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          u_ranks.level_valid[1] |-> (u_ranks.level[1][i-1] <= u_ranks.level[1][i]) == Ascending ||
          u_ranks.level[1][i-1] == u_ranks.level[1][i]);
    end
  end

  for (genvar i = 1; i < NetWays; i++) begin : g_sorted
    output_sorted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_o |-> out_data_o[i-1] <= out_data_o[i]);
  end
`endif

endmodule
