// =============================================================================
// opw_hjoin_probe_chain.sv : Full-key compare of long-key chain matches
// =============================================================================

module opw_hjoin_probe_chain
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_sync_ni,
    input  logic                      start_i,
    input  job_id_t                   job_i,
    input  join_type_e                join_type_i,
    input  logic                      long_i,
    input  spm_line_t                 tuple_base_i,
    input  logic       [         2:0] slot_lanes_i,
    input  logic                      stop_i,
    input  logic       [       511:0] walk_key_i,
    // walk control of the emit order
    input  logic                      walk_start_i,
    input  logic                      walk_active_i,
    input  logic                      emit_free_i,
    // chain walker
    input  logic                      walk_busy_i,
    input  logic                      walk_done_i,
    input  tuple_t                    walk_index_i,
    input  logic       [PosWidth-1:0] walk_pos_i,
    input  logic                      walk_match_valid_i,
    output logic                      walk_take_o,
    // compared chain matches
    output logic                      emit_o,
    output logic       [        63:0] row_o,
    output logic       [PosWidth-1:0] pos_o,
    output logic                      found_o,
    output logic                      finish_o,
    output logic                      bad_o,
    output logic                      idle_o,
    // tuple-store reads on ports 2 and 3
    output spm_req_t   [         1:0] spm_rd_req_o,
    output logic       [         1:0] spm_rd_req_valid_o,
    input  logic       [         1:0] spm_rd_req_ready_i,
    input  spm_rsp_t   [         1:0] spm_rd_rsp_i,
    input  logic       [         1:0] spm_rd_rsp_valid_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned Inflight = 8;

  /* verilator lint_off PINCONNECTEMPTY */

  logic emit_pairs;
  logic verify_valid;
  logic verify_ready;
  logic verify_equal;
  logic verify_bad;
  logic verify_out_valid;
  logic verify_take;
  logic verify_idle;
  logic equal_take;
  logic check_valid;
  logic end_q;
  logic found_q;

  assign emit_pairs   = join_type_i inside {JoinInner, JoinLeft, JoinRight};

  // ===========================================================================
  // Compare of each chain match
  // ===========================================================================

  assign verify_valid = long_i && walk_active_i && walk_match_valid_i && !stop_i;

  opw_hjoin_verify #(
      .Inflight(Inflight)
  ) u_verify (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_i             (job_i),
      .base_i            (tuple_base_i),
      .slot_lanes_i      (slot_lanes_i),
      .key_i             (walk_key_i),
      .index_i           (walk_index_i),
      .valid_i           (verify_valid),
      .ready_o           (verify_ready),
      .equal_o           (verify_equal),
      .row_o             (row_o),
      .bad_o             (verify_bad),
      .out_valid_o       (verify_out_valid),
      .out_ready_i       (verify_take),
      .idle_o            (verify_idle),
      .spm_rd_req_o      (spm_rd_req_o),
      .spm_rd_req_valid_o(spm_rd_req_valid_o),
      .spm_rd_req_ready_i(spm_rd_req_ready_i),
      .spm_rd_rsp_i      (spm_rd_rsp_i),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid_i & {2{long_i}})
  );

  // ===========================================================================
  // Match positions, waiting for their compares
  // ===========================================================================

  assign walk_take_o = walk_match_valid_i && (stop_i || verify_ready);
  assign equal_take  = walk_active_i && verify_out_valid && verify_equal && !stop_i;

  opw_fifo #(
      .T    (logic [PosWidth-1:0]),
      .Depth(Inflight)
  ) u_pos (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (start_i),
      .in_data_i  (walk_pos_i),
      .in_valid_i (long_i && walk_match_valid_i && walk_take_o && !stop_i),
      .in_ready_o (),
      .out_data_o (pos_o),
      .out_valid_o(check_valid),
      .out_ready_i(verify_take),
      .count_o    ()
  );

  always_comb begin
    verify_take = verify_out_valid;
    if (verify_equal && !stop_i && emit_pairs && !emit_free_i) verify_take = 1'b0;
  end

  // ===========================================================================
  // End of the walk
  // ===========================================================================

  assign finish_o = walk_active_i && (walk_done_i || end_q) && !walk_busy_i && verify_idle &&
      !verify_out_valid;
  assign emit_o = equal_take && verify_take && emit_pairs;
  assign found_o = found_q;
  assign bad_o = long_i && verify_take && verify_bad;
  assign idle_o = verify_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q   <= 1'b0;
      found_q <= 1'b0;
    end else if (start_i || walk_start_i) begin
      end_q   <= 1'b0;
      found_q <= 1'b0;
    end else begin
      if (walk_done_i) end_q <= 1'b1;
      if (long_i ? finish_o : walk_done_i) end_q <= 1'b0;
      if (equal_take && verify_take) found_q <= 1'b1;
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  position_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      long_i && walk_active_i && verify_take |-> check_valid);

  compare_only_long :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verify_valid |-> long_i);
`endif

endmodule
