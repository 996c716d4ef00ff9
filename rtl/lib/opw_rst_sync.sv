// =============================================================================
// opw_rst_sync.sv : Reset synchronizer, asynchronous assert
// =============================================================================

module opw_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

`ifndef SYNTHESIS
  held_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);

  release_after_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(rst_no) |-> $past(rst_ni, 2));
`endif

endmodule
