// =============================================================================
// opw_rst_pipe.sv : Reset pipeline of one layout unit
// =============================================================================

module opw_rst_pipe
  import opw_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [RstPipeStages-1:0] pipe_q;

  // Assert at once, release through the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= '0;
    end else begin
      pipe_q <= {pipe_q[RstPipeStages-2:0], 1'b1};
    end
  end

  // The input gates the output too, so the unit reads as in reset as soon as
  // the block reset is low, also at the start of a simulation from random flop
  // values where no reset edge reaches the pipeline flops
  assign rst_no = pipe_q[RstPipeStages-1] && rst_ni;

`ifndef SYNTHESIS
  stages_at_least_two :
  assert property (@(posedge clk_i) RstPipeStages >= 2);

  held_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);
`endif

endmodule
