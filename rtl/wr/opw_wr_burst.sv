// =============================================================================
// opw_wr_burst.sv : Write DMA burst client queues
// =============================================================================

module opw_wr_burst
  import opw_pkg::*;
#(
    parameter int unsigned Depth = 2
) (
    input  logic      clk_i,
    input  logic      rst_sync_ni,
    // partitioner
    input  wr_burst_t part_aw_i,
    input  logic      part_aw_valid_i,
    output logic      part_aw_ready_o,
    input  wr_beat_t  part_w_i,
    input  logic      part_w_valid_i,
    output logic      part_w_ready_o,
    // AW arbiter and W order
    output logic      accept_o,
    output job_id_t   accept_job_o,
    output wr_burst_t head_o,
    output logic      head_valid_o,
    input  logic      pop_i,
    output wr_beat_t  beat_o,
    output logic      beat_valid_o,
    input  logic      beat_pop_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // Open outputs of the library FIFOs are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  assign accept_o     = part_aw_valid_i && part_aw_ready_o;
  assign accept_job_o = part_aw_i.job;

  opw_fifo #(
      .T    (wr_burst_t),
      .Depth(Depth)
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (part_aw_i),
      .in_valid_i (part_aw_valid_i),
      .in_ready_o (part_aw_ready_o),
      .out_data_o (head_o),
      .out_valid_o(head_valid_o),
      .out_ready_i(pop_i),
      .count_o    ()
  );

  opw_fifo #(
      .T    (wr_beat_t),
      .Depth(Depth)
  ) u_w (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (part_w_i),
      .in_valid_i (part_w_valid_i),
      .in_ready_o (part_w_ready_o),
      .out_data_o (beat_o),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_pop_i),
      .count_o    ()
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  burst_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_aw_valid_i |-> part_aw_i.beats inside {[5'd1 : 5'd16]} && part_aw_i.addr[5:0] == '0 &&
      32'(part_aw_i.addr[11:6]) + 32'(part_aw_i.beats) <= PageBytes / BeatBytes);

  burst_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_aw_valid_i && !part_aw_ready_o |=> part_aw_valid_i && $stable(
      part_aw_i
  ));
`endif

endmodule
