// =============================================================================
// opw_wr_ctrl.sv : Write DMA control client queues and responses
// =============================================================================

module opw_wr_ctrl
  import opw_pkg::*;
#(
    parameter int unsigned Owed = 4
) (
    input  logic          clk_i,
    input  logic          rst_sync_ni,
    // client
    input  wr_ctrl_req_t  req_i,
    input  logic          req_valid_i,
    output logic          req_ready_o,
    output wr_ctrl_rsp_t  rsp_o,
    output logic          rsp_valid_o,
    input  logic          rsp_ready_i,
    // AW arbiter
    output job_id_t       accept_job_o,
    output logic          accept_counted_o,
    output wr_ctrl_req_t  head_o,
    output logic          head_valid_o,
    input  logic          pop_i,
    output logic          meta_ready_o,
    // B response of the oldest issued write
    output wr_ctrl_meta_t meta_o,
    input  logic          b_pop_i,
    input  logic          b_error_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned OwedWidth = $clog2(Owed + 1);

  // Open outputs of the library FIFOs are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  logic [OwedWidth-1:0] owed_q;
  logic                 accept;
  logic                 fifo_ready;
  logic                 rsp_take;

  // At most Owed writes without a taken response, so B never waits
  assign req_ready_o      = fifo_ready && (32'(owed_q) < Owed);
  assign accept           = req_valid_i && req_ready_o;

  // Job writes are counted for the release fence from acceptance on
  assign accept_job_o     = req_i.job;
  assign accept_counted_o = accept && req_i.job_write;
  assign rsp_take         = rsp_valid_o && rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OwedWidth'(accept) - OwedWidth'(rsp_take);
    end
  end

  // ===========================================================================
  // Requests, issued writes and responses
  // ===========================================================================

  opw_fifo #(
      .T    (wr_ctrl_req_t),
      .Depth(2)
  ) u_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (req_i),
      .in_valid_i (accept),
      .in_ready_o (fifo_ready),
      .out_data_o (head_o),
      .out_valid_o(head_valid_o),
      .out_ready_i(pop_i),
      .count_o    ()
  );

  opw_fifo #(
      .T    (wr_ctrl_meta_t),
      .Depth(Owed)
  ) u_meta (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_data_i('{tag: head_o.tag, job: head_o.job, job_write: head_o.job_write}),
      .in_valid_i(pop_i),
      .in_ready_o(meta_ready_o),
      .out_data_o(meta_o),
      .out_valid_o(),
      .out_ready_i(b_pop_i),
      .count_o()
  );

  opw_fifo #(
      .T    (wr_ctrl_rsp_t),
      .Depth(Owed)
  ) u_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  ('{tag: meta_o.tag, error: b_error_i}),
      .in_valid_i (b_pop_i),
      .in_ready_o (),
      .out_data_o (rsp_o),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .count_o    ()
  );

endmodule
