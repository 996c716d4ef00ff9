// =============================================================================
// opw_tb_reset.sv : Release check of every unit reset pipeline
// =============================================================================

module opw_tb_reset #(
    parameter int unsigned Stages = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rst_no
);

  // Block reset as the specification times it, from the rst_ni of opw_top
  logic [Stages-1:0] expect_q;

  always_ff @(posedge clk_i or negedge opw_tb_top.rst_n) begin
    if (!opw_tb_top.rst_n) begin
      expect_q <= '0;
    end else begin
      expect_q <= {expect_q[Stages-2:0], 1'b1};
    end
  end

  // Skip the edges before the first reset, when flops still hold random values
  same_release_cycle :
  assert property (@(posedge clk_i) opw_tb_top.cycle >= 2 |-> rst_no == expect_q[Stages-1])
  else $error("reset pipeline %m left reset out of step with the block");

  logic unused_input;
  assign unused_input = rst_ni;

endmodule
