// =============================================================================
// opw_hjoin_bloom.sv : Build-key Bloom filter with four probe lookups
// =============================================================================

module opw_hjoin_bloom
  import opw_hjoin_pkg::*;
#(
    // The filter is split into parts by its top index bits, one unit a part
    parameter int unsigned Parts = BloomParts,
    parameter int unsigned Part  = 0
) (
    input  logic                                  clk_i,
    input  logic                                  rst_sync_ni,
    input  logic                                  clear_i,
    input  logic                                  set_i,
    input  logic [BloomWidth-1:0]                 set_index_i,
    input  logic [     Lanes-1:0][BloomWidth-1:0] query_i,
    output logic [     Lanes-1:0]                 hit_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned PartWidth = BloomWidth - $clog2(Parts);
  localparam int unsigned Bits = 1 << PartWidth;

  logic [Bits-1:0] filter_q;
  logic            set_here;

  assign set_here = set_i && (32'(set_index_i >> PartWidth) == Part);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_q <= '0;
    end else if (clear_i) begin
      filter_q <= '0;
    end else if (set_here) begin
      filter_q[set_index_i[PartWidth-1:0]] <= 1'b1;
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_query
    assign hit_o[l] = (32'(query_i[l] >> PartWidth) == Part) && filter_q[query_i[l][PartWidth-1:0]];
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  set_sticks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_here && !clear_i |=> filter_q[$past(
      set_index_i[PartWidth-1:0]
  )]);
`endif

endmodule
