// =============================================================================
// opw_hjoin_probe_compare.sv : Long-key compares and confirm head results
// =============================================================================

module opw_hjoin_probe_compare
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_sync_ni,
    input  logic                                 start_i,
    input  job_id_t                              job_i,
    input  logic                                 long_i,
    input  spm_line_t                            tuple_base_i,
    input  logic      [               2:0]       slot_lanes_i,
    // compare requests in probe order
    input  logic      [             511:0]       key_i,
    input  tuple_t                               index_i,
    input  logic                                 valid_i,
    output logic                                 ready_o,
    // confirm head
    input  logic      [2*SlotsPerLine-1:0]       compared_i,
    input  logic                                 confirm_valid_i,
    input  logic                                 confirm_pop_i,
    output logic                                 complete_o,
    output logic      [2*SlotsPerLine-1:0]       equal_o,
    output logic      [2*SlotsPerLine-1:0][63:0] equal_row_o,
    output logic                                 bad_o,
    output logic                                 idle_o,
    // tuple-store reads on ports 4 and 5
    output spm_req_t  [               1:0]       spm_rd_req_o,
    output logic      [               1:0]       spm_rd_req_valid_o,
    input  logic      [               1:0]       spm_rd_req_ready_i,
    input  spm_rsp_t  [               1:0]       spm_rd_rsp_i,
    input  logic      [               1:0]       spm_rd_rsp_valid_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned ConfirmDepth = 16;  // long-key probes and compares in flight

  // ===========================================================================
  // Full-key compare
  // ===========================================================================

  logic verify_equal;
  logic [63:0] verify_row;
  logic verify_bad;
  logic verify_out_valid;
  logic verify_take;

  opw_hjoin_verify #(
      .Inflight(ConfirmDepth)
  ) u_verify (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_i             (job_i),
      .base_i            (tuple_base_i),
      .slot_lanes_i      (slot_lanes_i),
      .key_i             (key_i),
      .index_i           (index_i),
      .valid_i           (valid_i),
      .ready_o           (ready_o),
      .equal_o           (verify_equal),
      .row_o             (verify_row),
      .bad_o             (verify_bad),
      .out_valid_o       (verify_out_valid),
      .out_ready_i       (verify_take),
      .idle_o            (idle_o),
      .spm_rd_req_o      (spm_rd_req_o),
      .spm_rd_req_valid_o(spm_rd_req_valid_o),
      .spm_rd_req_ready_i(spm_rd_req_ready_i),
      .spm_rd_rsp_i      (spm_rd_rsp_i),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid_i & {2{long_i}})
  );

  // ===========================================================================
  // Results of the confirm head, in slot order
  // ===========================================================================

  logic [2*SlotsPerLine-1:0] collected_q;
  logic [2*SlotsPerLine-1:0] equal_q;
  logic [2*SlotsPerLine-1:0][63:0] equal_row_q;
  logic [2*SlotsPerLine-1:0] to_collect;
  logic [2*SlotsPerLine-1:0] collect_pick;

  assign to_collect = confirm_valid_i ? compared_i & ~collected_q : '0;
  assign collect_pick = to_collect & (~to_collect + 1'b1);
  assign verify_take = verify_out_valid && to_collect != '0;
  assign complete_o = confirm_valid_i &&
      (to_collect == '0 || (verify_take && to_collect == collect_pick));
  assign bad_o = verify_take && verify_bad;

  always_comb begin
    equal_o = equal_q;
    equal_row_o = equal_row_q;
    for (int s = 0; s < 2 * SlotsPerLine; s++) begin
      if (verify_take && collect_pick[s]) begin
        equal_o[s] = verify_equal;
        equal_row_o[s] = verify_row;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collected_q <= '0;
      equal_q     <= '0;
    end else if (start_i || confirm_pop_i) begin
      collected_q <= '0;
      equal_q     <= '0;
    end else if (verify_take) begin
      collected_q <= collected_q | collect_pick;
      equal_q     <= equal_o;
    end
  end

  always_ff @(posedge clk_i) begin
    equal_row_q <= equal_row_o;
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  pop_when_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) confirm_pop_i |-> complete_o);

  collect_within_compared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      confirm_valid_i |-> (collected_q & ~compared_i) == '0);
`endif

endmodule
