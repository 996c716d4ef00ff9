// =============================================================================
// opw_rd_deliver_bulk.sv : Read DMA refill and scan response queues
// =============================================================================

module opw_rd_deliver_bulk
  import opw_pkg::*;
#(
    parameter int unsigned RspDepth      = opw_rd_pkg::RdRspDepth,
    parameter int unsigned RspCountWidth = opw_rd_pkg::RdRspCountWidth
) (
    input  logic                                  clk_i,
    input  logic                                  rst_sync_ni,
    // read data of the refills and the scan
    input  rd_bulk_rsp_t                          rsp_i,
    input  logic         [2:0]                    push_i,
    output logic         [2:0][RspCountWidth-1:0] count_o,
    input  job_mask_t                             job_kill_next_i,
    // clients
    output rd_bulk_rsp_t [1:0]                    refill_rsp_o,
    output logic         [1:0]                    refill_rsp_valid_o,
    input  logic         [1:0]                    refill_rsp_ready_i,
    output beat_t                                 scan_src_o,
    output logic                                  scan_src_valid_o,
    input  logic                                  scan_src_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  job_mask_t job_kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) job_kill_i <= '0;
    else job_kill_i <= job_kill_next_i;
  end

  // Pushes are credited by the caller, so the FIFO readies are not needed
  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // Bulk responses
  // ===========================================================================

  // Beats of a job killed after they were queued are dropped at the output
  logic [1:0] refill_head_valid;
  logic [1:0] refill_head_dead;

  assign refill_head_dead[0] = refill_head_valid[0] && job_kill_i[refill_rsp_o[0].job];
  assign refill_head_dead[1] = refill_head_valid[1] && job_kill_i[refill_rsp_o[1].job];
  assign refill_rsp_valid_o  = refill_head_valid & ~refill_head_dead;

  for (genvar k = 0; k < 2; k++) begin : g_refill_rsp
    opw_fifo #(
        .T    (rd_bulk_rsp_t),
        .Depth(RspDepth)
    ) u_rsp (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_data_i  (rsp_i),
        .in_valid_i (push_i[k]),
        .in_ready_o (),
        .out_data_o (refill_rsp_o[k]),
        .out_valid_o(refill_head_valid[k]),
        .out_ready_i(refill_rsp_ready_i[k] || refill_head_dead[k]),
        .count_o    (count_o[k])
    );
  end

  opw_fifo #(
      .T    (beat_t),
      .Depth(RspDepth)
  ) u_scan_src (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (rsp_i.data),
      .in_valid_i (push_i[2]),
      .in_ready_o (),
      .out_data_o (scan_src_o),
      .out_valid_o(scan_src_valid_o),
      .out_ready_i(scan_src_ready_i),
      .count_o    (count_o[2])
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar k = 0; k < 3; k++) begin : g_room
    push_has_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        push_i[k] |-> 32'(count_o[k]) < RspDepth);
  end

  one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(push_i));
`endif

endmodule
