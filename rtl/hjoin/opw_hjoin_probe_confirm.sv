// =============================================================================
// opw_hjoin_probe_confirm.sv : Long-key confirm of the probe
// =============================================================================

module opw_hjoin_probe_confirm
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_sync_ni,
    input  logic                                      start_i,
    input  job_id_t                                   job_i,
    input  logic                                      long_i,
    input  logic                                      stop_i,
    input  spm_line_t                                 tuple_base_i,
    input  logic           [               2:0]       slot_lanes_i,
    input  logic           [             511:0]       key_i,               // key bytes 8 to 71
    input  logic                                      key_push_i,
    output logic                                      key_room_o,
    // window head
    input  probe_group_t                              head_i,
    input  spm_rsp_t       [    ProbePorts-1:0]       rsp_head_i,
    input  logic           [2*SlotsPerLine-1:0]       match_i,             // lane 0
    input  logic           [               1:0]       walk_i,              // lane 0
    input  link_t          [    ProbePorts-1:0]       link_i,
    input  logic                                      head_ready_i,
    input  logic                                      head_ecc_i,
    output logic                                      take_o,
    // confirm head, loaded for emission
    output probe_confirm_t                            confirm_o,
    output logic                                      confirm_valid_o,
    input  logic                                      confirm_pop_i,
    output logic                                      complete_o,
    output logic           [2*SlotsPerLine-1:0]       equal_o,
    output logic           [2*SlotsPerLine-1:0][63:0] equal_row_o,
    output logic           [             511:0]       walk_key_o,
    output logic                                      bad_o,
    output logic                                      idle_o,
    // tuple-store reads on ports 4 and 5
    output spm_req_t       [               1:0]       spm_rd_req_o,
    output logic           [               1:0]       spm_rd_req_valid_o,
    input  logic           [               1:0]       spm_rd_req_ready_i,
    input  spm_rsp_t       [               1:0]       spm_rd_rsp_i,
    input  logic           [               1:0]       spm_rd_rsp_valid_i
);

  // ===========================================================================
  // Compare requests
  // ===========================================================================

  logic [511:0] verify_key;
  tuple_t verify_index;
  logic verify_valid;
  logic verify_ready;

  // ===========================================================================
  // Key ring, compare issue and confirm queue
  // ===========================================================================

  opw_hjoin_probe_issue u_issue (
      .clk_i          (clk_i),
      .rst_sync_ni    (rst_sync_ni),
      .start_i        (start_i),
      .long_i         (long_i),
      .stop_i         (stop_i),
      .key_i          (key_i),
      .key_push_i     (key_push_i),
      .key_room_o     (key_room_o),
      .head_i         (head_i),
      .rsp_head_i     (rsp_head_i),
      .match_i        (match_i),
      .walk_i         (walk_i),
      .link_i         (link_i),
      .head_ready_i   (head_ready_i),
      .head_ecc_i     (head_ecc_i),
      .take_o         (take_o),
      .confirm_o      (confirm_o),
      .confirm_valid_o(confirm_valid_o),
      .confirm_pop_i  (confirm_pop_i),
      .walk_key_o     (walk_key_o),
      .verify_key_o   (verify_key),
      .verify_index_o (verify_index),
      .verify_valid_o (verify_valid),
      .verify_ready_i (verify_ready)
  );

  // ===========================================================================
  // Compares and results of the confirm head
  // ===========================================================================

  opw_hjoin_probe_compare u_compare (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .start_i           (start_i),
      .job_i             (job_i),
      .long_i            (long_i),
      .tuple_base_i      (tuple_base_i),
      .slot_lanes_i      (slot_lanes_i),
      .key_i             (verify_key),
      .index_i           (verify_index),
      .valid_i           (verify_valid),
      .ready_o           (verify_ready),
      .compared_i        (confirm_o.compared),
      .confirm_valid_i   (confirm_valid_o),
      .confirm_pop_i     (confirm_pop_i),
      .complete_o        (complete_o),
      .equal_o           (equal_o),
      .equal_row_o       (equal_row_o),
      .bad_o             (bad_o),
      .idle_o            (idle_o),
      .spm_rd_req_o      (spm_rd_req_o),
      .spm_rd_req_valid_o(spm_rd_req_valid_o),
      .spm_rd_req_ready_i(spm_rd_req_ready_i),
      .spm_rd_rsp_i      (spm_rd_rsp_i),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid_i)
  );

endmodule
