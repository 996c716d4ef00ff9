// =============================================================================
// opw_bsort_net.sv : Sixteen-input bitonic sorting network
// =============================================================================

module opw_bsort_net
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

  localparam int unsigned Levels = 4;
  localparam int unsigned Stages = Levels * (Levels + 1) / 2;

  // Block size and partner distance of each stage
  function automatic int unsigned stage_block(int unsigned stage);
    int unsigned s = 0;
    for (int unsigned k = 1; k <= Levels; k++) begin
      for (int unsigned j = k; j >= 1; j--) begin
        if (s == stage) return 1 << k;
        s++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned stage_distance(int unsigned stage);
    int unsigned s = 0;
    for (int unsigned k = 1; k <= Levels; k++) begin
      for (int unsigned j = k; j >= 1; j--) begin
        if (s == stage) return 1 << (j - 1);
        s++;
      end
    end
    return 0;
  endfunction

  // ===========================================================================
  // Stages
  // ===========================================================================

  T     [NetWays-1:0] level      [Stages+1];
  logic               level_valid[Stages+1];
  Tag                 level_tag  [Stages+1];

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

  // Data registers load every cycle, because the valid bits travel beside
  // them and an enable would cost a multiplexer on every bit
  always_ff @(posedge clk_i) begin
    in_data_q <= in_data_i;
  end

  assign level[0]       = in_data_q;
  assign level_valid[0] = in_valid_q;
  assign level_tag[0]   = in_tag_q;

  for (genvar s = 0; s < Stages; s++) begin : g_stage
    localparam int unsigned Block = stage_block(s);
    localparam int unsigned Distance = stage_distance(s);

    T [NetWays-1:0] exchanged;

    for (genvar i = 0; i < NetWays; i++) begin : g_way
      if ((i & Distance) == 0) begin : g_pair
        localparam int unsigned Partner = i + Distance;
        localparam bit Ascending = ((i & Block) == 0);
        logic swap;

        assign swap = (level[s][i] > level[s][Partner]) == Ascending;
        assign exchanged[i] = swap ? level[s][Partner] : level[s][i];
        assign exchanged[Partner] = swap ? level[s][i] : level[s][Partner];
      end
    end

    logic               valid_q;
    Tag                 tag_q;
    T     [NetWays-1:0] data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
        tag_q   <= Tag'(0);
      end else begin
        valid_q <= level_valid[s] && !flush_i;
        if (level_valid[s]) tag_q <= level_tag[s];
      end
    end

    always_ff @(posedge clk_i) begin
      data_q <= exchanged;
    end

    assign level[s+1]       = data_q;
    assign level_valid[s+1] = valid_q;
    assign level_tag[s+1]   = tag_q;
  end

  assign out_valid_o = level_valid[Stages];
  assign out_tag_o   = level_tag[Stages];
  assign out_data_o  = level[Stages];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar i = 1; i < NetWays; i++) begin : g_sorted
    output_sorted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_o |-> out_data_o[i-1] <= out_data_o[i]);
  end
`endif

endmodule
