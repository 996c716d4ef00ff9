// =============================================================================
// opw_bsort.sv : Bitonic run generator into scratchpad groups
// =============================================================================

module opw_bsort
  import opw_pkg::*;
  import opw_bsort_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic         clk_i,
    input  logic         rst_sync_ni,
    input  bsort_cmd_t   cmd_i,
    input  logic         cmd_valid_i,
    output logic         cmd_ready_o,
    output engine_done_t done_o,
    output logic         done_valid_o,
    input  slot_beat_t   rec_i,
    input  logic         rec_valid_i,
    output logic         rec_ready_o,
    output spm_req_t     spm_req_o,
    output logic         spm_req_valid_o,
    input  logic         spm_req_ready_i,
    output set_token_t   half_o,
    output logic         half_valid_o,
    input  logic         half_ready_i,
    input  logic         half_free_i,
    input  job_mask_t    job_kill_next_i
);

  // ===========================================================================
  // Connections
  // ===========================================================================

  logic                                               flush;
  logic                                               start;
  logic                                               clear;
  job_id_t                                            job;
  logic                                               long_keys;
  logic        [              2:0]                    lanes;
  logic        [              3:0]                    key_words;
  spm_line_t                                          group_base;
  logic        [             15:0]                    group_lines;

  logic                                               stage_valid;
  logic                                               stage_high;
  logic                                               stage_pair;
  net_row_t                                           stage_row;
  logic        [StoreRowWidth-1:0]                    stage_first_row;
  logic                                               stage_issue;

  group_t                                             group;
  logic                                               group_valid;
  logic                                               group_ready;

  logic                                               writer_read;
  logic        [     Replicas-1:0][StoreRowWidth-1:0] writer_row;
  logic                                               refine_read;
  logic                                               refine_store_busy;
  logic        [     Replicas-1:0][StoreRowWidth-1:0] refine_row;
  beat_t       [     Replicas-1:0]                    store_data;
  logic                                               rows_free_valid;
  logic        [  StoreRowWidth:0]                    rows_free;
  logic                                               halves_free;
  logic                                               pass_done;

  logic                                               net_in_valid;
  net_tag_t                                           net_in_tag;
  net_row_t                                           net_in_data;
  logic                                               net_mid_valid;
  net_tag_t                                           net_mid_tag;
  net_row_t                                           net_mid_data;
  logic                                               net_out_valid;
  net_tag_t                                           net_out_tag;
  net_row_t                                           net_out_data;

  group_row_t                                         merged;
  logic                                               merged_long;
  logic                                               merged_again;
  logic        [StoreRowWidth-1:0]                    sort_first_row;
  logic                                               refine_issue_valid;
  logic                                               refine_issue_high;
  net_row_t                                           refine_issue_data;
  logic                                               refine_issue_ready;
  perm_t                                              refine_perm;
  logic                                               refine_perm_valid;

  held_group_t                                        hold;
  logic                                               hold_valid;
  logic                                               hold_ready;
  held_group_t                                        held;
  logic                                               held_valid;
  logic                                               held_ready;

  perm_t                                              perm;
  logic                                               perm_valid;
  logic                                               perm_ready;

  // ===========================================================================
  // Control, lane store and staging
  // ===========================================================================

  opw_bsort_in #(
      .Cfg(Cfg)
  ) u_in (
      .clk_i            (clk_i),
      .rst_sync_ni      (rst_sync_ni),
      .cmd_i            (cmd_i),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .done_o           (done_o),
      .done_valid_o     (done_valid_o),
      .rec_i            (rec_i),
      .rec_valid_i      (rec_valid_i),
      .rec_ready_o      (rec_ready_o),
      .job_kill_next_i  (job_kill_next_i),
      .flush_o          (flush),
      .start_o          (start),
      .clear_o          (clear),
      .job_o            (job),
      .long_o           (long_keys),
      .lanes_o          (lanes),
      .key_words_o      (key_words),
      .group_base_o     (group_base),
      .group_lines_o    (group_lines),
      .stage_valid_o    (stage_valid),
      .stage_high_o     (stage_high),
      .stage_pair_o     (stage_pair),
      .stage_row_o      (stage_row),
      .stage_first_row_o(stage_first_row),
      .stage_issue_i    (stage_issue),
      .group_o          (group),
      .group_valid_o    (group_valid),
      .group_ready_i    (group_ready),
      .writer_read_i    (writer_read),
      .writer_row_i     (writer_row),
      .refine_read_i    (refine_read),
      .refine_row_i     (refine_row),
      .store_data_o     (store_data),
      .rows_free_valid_i(rows_free_valid),
      .rows_free_i      (rows_free),
      .halves_free_i    (halves_free),
      .pass_done_i      (pass_done)
  );

  // ===========================================================================
  // Pass issue and merge layer
  // ===========================================================================

  opw_bsort_issue u_issue (
      .clk_i               (clk_i),
      .rst_sync_ni         (rst_sync_ni),
      .flush_next_i        (flush),
      .start_next_i        (start),
      .long_i              (long_keys),
      .stage_valid_i       (stage_valid),
      .stage_high_i        (stage_high),
      .stage_pair_i        (stage_pair),
      .stage_row_i         (stage_row),
      .stage_first_row_i   (stage_first_row),
      .stage_issue_o       (stage_issue),
      .net_valid_o         (net_in_valid),
      .net_tag_o           (net_in_tag),
      .net_data_o          (net_in_data),
      .net_valid_i         (net_out_valid),
      .net_tag_i           (net_out_tag),
      .net_data_i          (net_out_data),
      .merged_o            (merged),
      .merged_long_o       (merged_long),
      .merged_again_o      (merged_again),
      .sort_first_row_o    (sort_first_row),
      .refine_issue_valid_i(refine_issue_valid),
      .refine_issue_high_i (refine_issue_high),
      .refine_issue_data_i (refine_issue_data),
      .refine_issue_ready_o(refine_issue_ready),
      .refine_perm_i       (refine_perm),
      .refine_perm_valid_i (refine_perm_valid),
      .perm_o              (perm),
      .perm_valid_o        (perm_valid),
      .perm_ready_i        (perm_ready)
  );

  // ===========================================================================
  // Sorting network
  // ===========================================================================

  opw_bsort_net_lo #(
      .T  (entry_t),
      .Tag(net_tag_t)
  ) u_net_lo (
      .clk_i       (clk_i),
      .rst_sync_ni (rst_sync_ni),
      .flush_next_i(clear),
      .in_valid_i  (net_in_valid),
      .in_tag_i    (net_in_tag),
      .in_data_i   (net_in_data),
      .out_valid_o (net_mid_valid),
      .out_tag_o   (net_mid_tag),
      .out_data_o  (net_mid_data)
  );

  opw_bsort_net_hi #(
      .T  (entry_t),
      .Tag(net_tag_t)
  ) u_net_hi (
      .clk_i       (clk_i),
      .rst_sync_ni (rst_sync_ni),
      .flush_next_i(clear),
      .in_valid_i  (net_mid_valid),
      .in_tag_i    (net_mid_tag),
      .in_data_i   (net_mid_data),
      .out_valid_o (net_out_valid),
      .out_tag_o   (net_out_tag),
      .out_data_o  (net_out_data)
  );

  // ===========================================================================
  // Tie-break rounds
  // ===========================================================================

  opw_bsort_refine u_refine (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .flush_next_i      (clear),
      .lanes_per_record_i(lanes),
      .key_words_i       (key_words),
      .first_row_i       (sort_first_row),
      .result_i          (merged),
      .result_valid_i    (merged_long),
      .again_valid_i     (merged_again),
      .writer_read_i     (writer_read),
      .store_read_o      (refine_read),
      .store_row_o       (refine_row),
      .store_data_i      (store_data),
      .store_busy_o      (refine_store_busy),
      .hold_o            (hold),
      .hold_valid_o      (hold_valid),
      .hold_ready_i      (hold_ready),
      .held_i            (held),
      .held_valid_i      (held_valid),
      .held_ready_o      (held_ready),
      .issue_valid_o     (refine_issue_valid),
      .issue_high_o      (refine_issue_high),
      .issue_data_o      (refine_issue_data),
      .issue_ready_i     (refine_issue_ready),
      .perm_o            (refine_perm),
      .perm_valid_o      (refine_perm_valid)
  );

  opw_bsort_held u_held (
      .clk_i       (clk_i),
      .rst_sync_ni (rst_sync_ni),
      .flush_next_i(clear),
      .in_i        (hold),
      .in_valid_i  (hold_valid),
      .in_ready_o  (hold_ready),
      .out_o       (held),
      .out_valid_o (held_valid),
      .out_ready_i (held_ready)
  );

  // ===========================================================================
  // Group writer
  // ===========================================================================

  opw_bsort_out u_out (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .flush_next_i      (flush),
      .start_next_i      (start),
      .lanes_per_record_i(lanes),
      .group_base_i      (group_base),
      .group_lines_i     (group_lines),
      .job_i             (job),
      .group_i           (group),
      .group_valid_i     (group_valid),
      .group_ready_o     (group_ready),
      .perm_i            (perm),
      .perm_valid_i      (perm_valid),
      .perm_ready_o      (perm_ready),
      .store_read_o      (writer_read),
      .store_row_o       (writer_row),
      .store_data_i      (store_data),
      .store_busy_i      (refine_store_busy),
      .rows_free_valid_o (rows_free_valid),
      .rows_free_o       (rows_free),
      .spm_req_o         (spm_req_o),
      .spm_req_valid_o   (spm_req_valid_o),
      .spm_req_ready_i   (spm_req_ready_i),
      .half_o            (half_o),
      .half_valid_o      (half_valid_o),
      .half_ready_i      (half_ready_i),
      .half_free_i       (half_free_i),
      .halves_free_o     (halves_free),
      .pass_done_o       (pass_done)
  );

endmodule
