// =============================================================================
// opw_bsort_held.sv : Queue of groups waiting for the tie-break rounds
// =============================================================================

module opw_bsort_held
  import opw_pkg::*;
  import opw_bsort_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_sync_ni,
    input  logic        flush_next_i,
    input  held_group_t in_i,
    input  logic        in_valid_i,
    output logic        in_ready_o,
    output held_group_t out_o,
    output logic        out_valid_o,
    input  logic        out_ready_i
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

  // The group credits bound the queue, so its count is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (held_group_t),
      .Depth(PermDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (in_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .out_data_o (out_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_ready_o);
`endif

endmodule
