// =============================================================================
// opw_bsort_stage.sv : One compare-exchange rank of the network
// =============================================================================

module opw_bsort_stage
  import opw_bsort_pkg::*;
#(
    parameter type         T        = entry_t,
    parameter type         Tag      = net_tag_t,
    parameter int unsigned Block    = 2,
    parameter int unsigned Distance = 1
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

  T [NetWays-1:0] exchanged;

  for (genvar i = 0; i < NetWays; i++) begin : g_way
    if ((i & Distance) == 0) begin : g_pair
      localparam int unsigned Partner = i + Distance;
      localparam bit Ascending = ((i & Block) == 0);
      logic swap;

      assign swap = (in_data_i[i] > in_data_i[Partner]) == Ascending;
      assign exchanged[i] = swap ? in_data_i[Partner] : in_data_i[i];
      assign exchanged[Partner] = swap ? in_data_i[i] : in_data_i[Partner];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_tag_o   <= Tag'(0);
    end else begin
      out_valid_o <= in_valid_i && !flush_i;
      if (in_valid_i) out_tag_o <= in_tag_i;
    end
  end

  // Data registers load every cycle, because the valid bits travel beside
  // them and an enable would cost a multiplexer on every bit
  always_ff @(posedge clk_i) begin
    out_data_o <= exchanged;
  end

endmodule
