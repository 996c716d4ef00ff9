// =============================================================================
// opw_hjoin_build_read.sv : Build insert queue and bucket line reads
// =============================================================================

module opw_hjoin_build_read
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
#(
    parameter int unsigned RspDepth = 8
) (
    input  logic                 clk_i,
    input  logic                 rst_sync_ni,
    input  logic                 start_i,
    input  job_id_t              job_i,
    input  logic                 keep_null_i,
    input  logic                 run_i,
    input  logic                 stop_i,
    input  seq_t                 done_seq_i,
    input  hj_key_t              in_i,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    output spm_req_t       [1:0] spm_rd_req_o,
    output logic           [1:0] spm_rd_req_valid_o,
    input  logic           [1:0] spm_rd_req_ready_i,
    input  spm_rsp_t       [1:0] spm_rd_rsp_i,
    input  logic           [1:0] spm_rd_rsp_valid_i,
    output hj_build_pend_t       pend_o,
    output spm_rsp_t       [1:0] rsp_o,
    output logic                 head_valid_o,           // insert and both lines present
    input  logic                 head_pop_i,
    output logic                 idle_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  /* verilator lint_off PINCONNECTEMPTY */

  seq_t issue_seq_q;

  // ===========================================================================
  // Read issue
  // ===========================================================================

  logic [1:0] port_ready;
  logic [1:0] port_idle;
  logic [1:0] rsp_valid;
  logic pend_ready;
  logic pend_valid;
  logic issue;
  logic drop;
  spm_line_t [1:0] issue_line;

  assign issue_line[0] = in_i.line1;
  assign issue_line[1] = in_i.line2;

  // Null keys are dropped before they take a sequence number, except for a
  // right outer join, which keeps them so that the unmatched pass emits them.
  assign drop = in_valid_i && (stop_i || (in_i.rec.is_null && !keep_null_i));
  assign issue = in_valid_i && !drop && run_i && (&port_ready) && pend_ready &&
      32'(seq_t'(issue_seq_q - done_seq_i)) < BuildWindow - 1;
  assign in_ready_o = run_i && (drop || issue);

  for (genvar p = 0; p < 2; p++) begin : g_port
    opw_hjoin_rdport #(
        .RspDepth(RspDepth)
    ) u_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .job_i       (job_i),
        .line_i      (issue_line[p]),
        .push_i      (issue),
        .ready_o     (port_ready[p]),
        .req_o       (spm_rd_req_o[p]),
        .req_valid_o (spm_rd_req_valid_o[p]),
        .req_pop_i   (spm_rd_req_valid_o[p] && spm_rd_req_ready_i[p]),
        .rsp_i       (spm_rd_rsp_i[p]),
        .rsp_push_i  (spm_rd_rsp_valid_i[p]),
        .head_o      (rsp_o[p]),
        .head_valid_o(rsp_valid[p]),
        .head_pop_i  (head_pop_i),
        .idle_o      (port_idle[p])
    );
  end

  // ===========================================================================
  // Pending inserts
  // ===========================================================================

  opw_fifo #(
      .T    (hj_build_pend_t),
      .Depth(RspDepth)
  ) u_pend (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_data_i(
      '{
          rec: in_i.rec,
          line1: in_i.line1,
          line2: in_i.line2,
          seq: BuildWindowWidth'(issue_seq_q),
          window: BuildWindowWidth'(issue_seq_q - done_seq_i)
      }
      ),
      .in_valid_i(issue),
      .in_ready_o(pend_ready),
      .out_data_o(pend_o),
      .out_valid_o(pend_valid),
      .out_ready_i(head_pop_i),
      .count_o()
  );

  assign head_valid_o = pend_valid && (&rsp_valid);
  assign idle_o = !pend_valid && (&port_idle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_seq_q <= '0;
    end else if (start_i) begin
      issue_seq_q <= '0;
    end else if (issue) begin
      issue_seq_q <= issue_seq_q + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(seq_t'(issue_seq_q - done_seq_i)) < BuildWindow);

  pop_with_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_pop_i |-> head_valid_o);

  lines_follow_insert :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid[0] || rsp_valid[1] |-> pend_valid);
`endif

endmodule
