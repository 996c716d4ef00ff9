// =============================================================================
// opw_hjoin_rowfetch.sv : Tuple-store indexes to build row IDs
// =============================================================================

module opw_hjoin_rowfetch
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_sync_ni,
    input  logic             start_i,
    input  logic             kill_i,
    input  job_id_t          job_i,
    input  spm_line_t        base_i,
    input  logic       [2:0] slot_lanes_i,
    input  slot_beat_t       in_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    output slot_beat_t       out_o,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic             error_o,
    output logic             idle_o,
    output spm_req_t   [1:0] spm_rd_req_o,
    output logic       [1:0] spm_rd_req_valid_o,
    input  logic       [1:0] spm_rd_req_ready_i,
    input  spm_rsp_t   [1:0] spm_rd_rsp_i,
    input  logic       [1:0] spm_rd_rsp_valid_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // Records arrive as (all-ones, index) pairs and leave one a beat as
  // (all-ones, row ID), followed by the end-of-pass beat.
  // The end-of-set flag has no meaning for the unmatched scan
  /* verilator lint_off UNUSEDSIGNAL */
  slot_beat_t beat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hold_q;
  logic [2:0] next_q;
  logic eop_wait_q;
  logic issue;
  logic issue_ready;
  logic last_issue;
  logic equal;
  logic [63:0] row;
  logic bad;
  logic result_valid;
  logic result_take;
  logic verify_idle;
  logic out_free;
  logic stop_q;

  // ===========================================================================
  // Split beats into indexes
  // ===========================================================================

  // A killed pass takes and drops the rest of its input
  assign in_ready_o = (!hold_q && !eop_wait_q) || stop_q;
  assign issue = hold_q && next_q < beat_q.lanes && issue_ready && !stop_q;
  assign last_issue = next_q + 3'd1 >= beat_q.lanes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      next_q     <= '0;
      eop_wait_q <= 1'b0;
      stop_q     <= 1'b0;
    end else if (start_i) begin
      hold_q     <= 1'b0;
      next_q     <= '0;
      eop_wait_q <= 1'b0;
      stop_q     <= 1'b0;
    end else if (stop_q || kill_i) begin
      hold_q     <= 1'b0;
      eop_wait_q <= 1'b0;
      stop_q     <= 1'b1;
    end else begin
      if (in_valid_i && in_ready_o) begin
        hold_q <= 1'b1;
        next_q <= '0;
      end
      if (issue) next_q <= next_q + 3'd1;
      if (hold_q && (next_q >= beat_q.lanes || (issue && last_issue))) begin
        hold_q <= 1'b0;
        if (beat_q.eop) eop_wait_q <= 1'b1;
      end
      if (eop_wait_q && out_free && verify_idle && !result_valid) eop_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) beat_q <= in_i;
  end

  opw_hjoin_verify #(
      .Compare(1'b0)
  ) u_verify (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_i             (job_i),
      .base_i            (base_i),
      .slot_lanes_i      (slot_lanes_i),
      .key_i             ('0),
      .index_i           (tuple_t'(beat_q.data[128*next_q+64+:64])),
      .valid_i           (hold_q && next_q < beat_q.lanes && !stop_q),
      .ready_o           (issue_ready),
      .equal_o           (equal),
      .row_o             (row),
      .bad_o             (bad),
      .out_valid_o       (result_valid),
      .out_ready_i       (result_take),
      .idle_o            (verify_idle),
      .spm_rd_req_o      (spm_rd_req_o),
      .spm_rd_req_valid_o(spm_rd_req_valid_o),
      .spm_rd_req_ready_i(spm_rd_req_ready_i),
      .spm_rd_rsp_i      (spm_rd_rsp_i),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid_i)
  );

  // ===========================================================================
  // Row IDs out
  // ===========================================================================

  logic out_valid_q;
  slot_beat_t out_q;
  logic error_q;

  assign out_free = !out_valid_q || out_ready_i;
  assign result_take = result_valid && (out_free || stop_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      error_q     <= 1'b0;
    end else if (start_i) begin
      out_valid_q <= 1'b0;
      error_q     <= 1'b0;
    end else if (stop_q) begin
      out_valid_q <= 1'b0;
    end else begin
      if (out_ready_i) out_valid_q <= 1'b0;
      if (result_take && !bad && !error_q) out_valid_q <= 1'b1;
      if (eop_wait_q && out_free && verify_idle && !result_valid) out_valid_q <= 1'b1;
      if (result_take && bad) error_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_q <= '0;
      if (result_take) begin
        out_q.data[127:0] <= {row, NoRow};
        out_q.lanes       <= 3'd1;
      end else if (eop_wait_q) begin
        out_q.eop <= 1'b1;
      end
    end
  end

  assign out_o = out_q;
  assign out_valid_o = out_valid_q;
  assign error_o = error_q;
  assign idle_o      = (stop_q || (!hold_q && !eop_wait_q && !out_valid_q)) && verify_idle &&
      !result_valid;

  // The compare result has no meaning for an index lookup
  logic unused;
  assign unused = equal;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !kill_i && !stop_q |=> out_valid_o && $stable(
      out_o
  ));
`endif

endmodule
