// =============================================================================
// opw_sched.sv : Job table, pass sequencing and completion
// =============================================================================

module opw_sched
  import opw_pkg::*;
  import opw_sched_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_sync_ni,
    // opw_cmdq
    input  launch_t                         launch_i,
    input  logic                            launch_valid_i,
    output logic                            launch_ready_o,
    output retire_t                         retire_o,
    output logic                            retire_valid_o,
    input  logic                            retire_ready_i,
    input  queue_id_t                       abort_queue_i,
    input  status_e                         abort_code_i,
    input  logic                            abort_valid_i,
    output logic                            abort_ready_o,
    output job_mask_t                       job_kill_o,
    // opw_rd control client
    output rd_ctrl_req_t                    rd_req_o,
    output logic                            rd_req_valid_o,
    input  logic                            rd_req_ready_i,
    input  rd_ctrl_rsp_t                    rd_rsp_i,
    input  logic                            rd_rsp_valid_i,
    output logic                            rd_rsp_ready_o,
    // scan engine
    output scan_cmd_t                       scan_cmd_o,
    output logic                            scan_cmd_valid_o,
    input  logic                            scan_cmd_ready_i,
    input  engine_done_t                    scan_done_i,
    input  logic                            scan_done_valid_i,
    // job errors
    input  job_err_t                        rd_err_i,
    input  logic                            rd_err_valid_i,
    output logic                            rd_err_ready_o,
    input  job_err_t                        wr_err_i,
    input  logic                            wr_err_valid_i,
    output logic                            wr_err_ready_o,
    input  job_err_t                        spm_err_i,
    input  logic                            spm_err_valid_i,
    output logic                            spm_err_ready_o,
    // opw_norm
    output norm_cmd_t                       norm_cmd_o,
    output logic                            norm_cmd_valid_o,
    input  logic                            norm_cmd_ready_i,
    input  engine_done_t                    norm_done_i,
    input  logic                            norm_done_valid_i,
    // opw_bsort
    output bsort_cmd_t                      bsort_cmd_o,
    output logic                            bsort_cmd_valid_o,
    input  logic                            bsort_cmd_ready_i,
    input  engine_done_t                    bsort_done_i,
    input  logic                            bsort_done_valid_i,
    // opw_filt
    output filt_cmd_t                       filt_cmd_o,
    output logic                            filt_cmd_valid_o,
    input  logic                            filt_cmd_ready_i,
    input  engine_done_t                    filt_done_i,
    input  logic                            filt_done_valid_i,
    input  rd_ctrl_req_t                    filt_rd_req_i,
    input  logic                            filt_rd_req_valid_i,
    output logic                            filt_rd_req_ready_o,
    output rd_ctrl_rsp_t                    filt_rd_rsp_o,
    output logic                            filt_rd_rsp_valid_o,
    input  logic                            filt_rd_rsp_ready_i,
    output rec_dest_e                       rec_dest_o,
    output logic                            rec_raw_o,
    // opw_part
    output part_cmd_t                       part_cmd_o,
    output logic                            part_cmd_valid_o,
    input  logic                            part_cmd_ready_i,
    input  part_done_t                      part_done_i,
    input  logic                            part_done_valid_i,
    // opw_hjoin
    output hjoin_cmd_t                      hjoin_cmd_o,
    output logic                            hjoin_cmd_valid_o,
    input  logic                            hjoin_cmd_ready_i,
    input  engine_done_t                    hjoin_done_i,
    input  logic                            hjoin_done_valid_i,
    input  addr_t                           hjoin_done_addr_i,
    // merge0 and merge1
    output merge_cmd_t     [           1:0] merge_cmd_o,
    output logic           [           1:0] merge_cmd_valid_o,
    input  logic           [           1:0] merge_cmd_ready_i,
    output merge_leaf_t    [           1:0] merge_leaf_o,
    output logic           [           1:0] merge_leaf_valid_o,
    input  logic           [           1:0] merge_leaf_ready_i,
    input  engine_done_t   [           1:0] merge_done_i,
    input  logic           [           1:0] merge_done_valid_i,
    input  tree_pos_t      [           1:0] leaf_position_i,
    input  merge_ways_t    [           1:0] leaf_ways_i,
    // opw_wr
    output stream_cfg_t    [NumStreams-1:0] stream_cfg_o,
    output logic           [NumStreams-1:0] stream_cfg_valid_o,
    input  stream_status_t [NumStreams-1:0] stream_status_i,
    output wr_ctrl_req_t                    wr_req_o,
    output logic                            wr_req_valid_o,
    input  logic                            wr_req_ready_i,
    input  wr_ctrl_rsp_t                    wr_rsp_i,
    input  logic                            wr_rsp_valid_i,
    output logic                            wr_rsp_ready_o,
    output cmpl_req_t                       cmpl_req_o,
    output logic                            cmpl_req_valid_o,
    input  logic                            cmpl_req_ready_i,
    input  cmpl_rsp_t                       cmpl_rsp_i,
    input  logic                            cmpl_rsp_valid_i,
    input  job_mask_t                       wr_busy_i,
    input  job_mask_t                       rd_busy_i
);

  // ===========================================================================
  // Job table
  // ===========================================================================

  phase_e    [      MaxJobs-1:0] phase;
  pkt_type_e                     sel_kind;
  status_e                       sel_status;
  job_mask_t                     resume;
  logic                          sel_resume;
  logic                          sel_cont_resume;
  job_mask_t                     killed;
  job_mask_t                     merge_next;
  pass_e     [      MaxJobs-1:0] pass;
  job_mask_t                     out_pass;
  logic                          sel_wide;
  logic                          sel_scatter;
  job_mask_t                     tree;
  job_mask_t                     running;
  job_mask_t                     service;
  job_mask_t                     pick;
  job_mask_t                     free_onehot;
  addr_t                         sel_err_addr;
  err_src_e                      sel_err_src;
  logic                          single_run;
  logic                          retire_take;
  logic                          ready;
  logic                          front_mbox;
  logic      [     NumTrees-1:0] merge_mbox;
  logic                          wr_mbox;
  logic                          cmpl_mbox;
  logic                          retire_mbox;
  logic                          front_free;
  logic      [     NumTrees-1:0] tree_free;
  logic                          pool_fit;
  logic                          narrow_fit;
  logic                          wide_fit;
  spm_line_t                     rungen_line;
  spm_line_t                     pool_line;
  job_mask_t                     pass_complete;
  logic      [NumSegClasses-1:0] class_fit;
  logic                          hjoin_free;
  logic                          join_stream_free;
  logic                          part_hold;
  job_id_t                       part_holder;
  spm_line_t                     class_line;
  spm_line_t                     hjoin_line;

  // Ready outputs stay low while in reset
  assign abort_ready_o   = ready;
  assign rd_err_ready_o  = ready;
  assign wr_err_ready_o  = ready;
  assign spm_err_ready_o = ready;
  assign wr_rsp_ready_o  = ready;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  job_id_t                                      sel;
  logic                                         tree_sel;
  job_ctx_t                                     ctx;
  beat_t        [                          6:0] stage;
  logic                                         launch_take;
  job_id_t                                      launch_job;
  logic                                         launch_bad;
  logic                                         seq_phase_we;
  phase_e                                       seq_phase;
  logic                                         seq_status_we;
  status_e                                      seq_status;
  logic                                         seq_pass_we;
  pass_e                                        seq_pass;
  logic                                         cont_checked;
  logic                                         cont_accept;
  logic                                         cont_merge;
  logic                                         plan_write;
  logic                                         pass_release;
  logic                                         leaf_hold;
  logic                                         leaf_done;
  logic                                         record_build;
  logic                                         retire_issue;
  logic                                         rungen_issue;
  logic                                         merge_issue;
  logic                                         check_issue;
  logic                                         part_issue;
  logic                                         build_issue;
  logic                                         probe_issue;
  logic                                         unmatched_issue;
  logic                                         records;
  logic                                         job_end;
  logic                                         cont_push;
  logic         [                          2:0] cont_beat;
  logic         [                         31:0] cont_kind;
  leaf_plan_t                                   leaves_plan;
  leaf_plan_t                                   resume_plan;
  logic                                         cont_refused;
  logic         [                 NumTrees-1:0] leaves_refused;
  logic                                         cont_beat_valid;
  job_id_t                                      cont_beat_job;
  logic         [                          2:0] cont_beat_index;
  merge_ways_t  [                  MaxJobs-1:0] position_count;
  job_mask_t                                    position_sum_ok;
  logic         [                 NumTrees-1:0] position_read;
  job_id_t      [                 NumTrees-1:0] position_job;
  pos_word_t    [                 NumTrees-1:0] position_word;
  logic         [                 NumTrees-1:0] position_grant;
  logic         [                 NumTrees-1:0] position_valid;
  leaf_pos_t    [                          7:0] position_data;
  logic         [                          5:0] merge_ways;
  logic         [                         15:0] merge_sets;
  logic                                         merge_to_output;
  addr_t                                        merge_out_base;
  fetch_cmd_t                                   fetch_cmd;
  logic                                         fetch_cmd_valid;
  logic                                         fetch_cmd_ready;
  fetch_done_t                                  fetch_done;
  logic                                         fetch_done_valid;
  logic                                         desc_re;
  logic         [$clog2(MaxJobs*DescBeats)-1:0] desc_raddr;
  beat_t                                        desc_rdata;
  rd_ctrl_req_t                                 fetch_rd_req;
  logic                                         fetch_rd_req_valid;
  logic                                         fetch_rd_req_ready;
  rd_ctrl_rsp_t                                 fetch_rd_rsp;
  logic                                         fetch_rd_rsp_valid;
  logic                                         fetch_rd_rsp_ready;
  addr_t                                        filt_addr;
  plan_t                                        plan;
  logic                                         plan_start;
  logic                                         plan_done;
  logic                                         recount;
  logic         [                         63:0] plan_rows;
  logic         [            RunLevelWidth-1:0] load_level;
  logic                                         merge_calc;
  logic                                         load;
  logic         [                          3:0] load_step;
  logic                                         load_cont;
  beat_t                                        head;
  logic         [                         63:0] part_records;
  logic         [                         63:0] part_required;
  logic         [                         63:0] join_count;
  logic         [                         63:0] join_bytes;
  logic                                         join_full;
  logic                                         join_start;
  join_event_e                                  join_event;
  pass_e                                        join_pass;
  logic                                         join_done;
  join_step_t                                   join_step;

  opw_sched_seq u_seq (
      .clk_i            (clk_i),
      .rst_sync_ni      (rst_sync_ni),
      .launch_i         (launch_i),
      .launch_valid_i   (launch_valid_i),
      .launch_ready_o   (launch_ready_o),
      .ready_i          (ready),
      .phase_i          (phase),
      .resume_i         (resume),
      .killed_i         (killed),
      .merge_next_i     (merge_next),
      .pass_i           (pass),
      .out_pass_i       (out_pass),
      .tree_i           (tree),
      .service_i        (service),
      .pick_i           (pick),
      .free_i           (free_onehot),
      .launch_take_o    (launch_take),
      .launch_job_o     (launch_job),
      .launch_bad_o     (launch_bad),
      .phase_we_o       (seq_phase_we),
      .phase_o          (seq_phase),
      .status_we_o      (seq_status_we),
      .status_o         (seq_status),
      .pass_we_o        (seq_pass_we),
      .pass_o           (seq_pass),
      .cont_checked_o   (cont_checked),
      .cont_accept_o    (cont_accept),
      .cont_merge_o     (cont_merge),
      .plan_write_o     (plan_write),
      .pass_release_o   (pass_release),
      .leaf_hold_o      (leaf_hold),
      .leaf_done_o      (leaf_done),
      .leaves_refused_i (leaves_refused),
      .cont_refused_o   (cont_refused),
      .complete_o       (record_build),
      .retire_issue_o   (retire_issue),
      .sel_o            (sel),
      .tree_sel_o       (tree_sel),
      .ctx_o            (ctx),
      .single_run_o     (single_run),
      .level_o          (load_level),
      .wr_mbox_i        (wr_mbox),
      .wr_req_ready_i   (wr_req_ready_i),
      .merge0_free_i    (tree_free[0]),
      .rungen_issue_o   (rungen_issue),
      .merge_issue_o    (merge_issue),
      .check_issue_o    (check_issue),
      .part_issue_o     (part_issue),
      .build_issue_o    (build_issue),
      .probe_issue_o    (probe_issue),
      .unmatched_issue_o(unmatched_issue),
      .records_o        (records),
      .job_end_o        (job_end),
      .cont_push_o      (cont_push),
      .cont_beat_o      (cont_beat),
      .cont_kind_o      (cont_kind),
      .merge_calc_o     (merge_calc),
      .rec_dest_o       (rec_dest_o),
      .rec_raw_o        (rec_raw_o),
      .fetch_cmd_o      (fetch_cmd),
      .fetch_cmd_valid_o(fetch_cmd_valid),
      .fetch_cmd_ready_i(fetch_cmd_ready),
      .desc_re_o        (desc_re),
      .desc_raddr_o     (desc_raddr),
      .load_o           (load),
      .load_step_o      (load_step),
      .load_cont_o      (load_cont),
      .job_beat_i       (stage[0]),
      .table_beat_i     (stage[1]),
      .plan_start_o     (plan_start),
      .recount_o        (recount),
      .plan_rows_o      (plan_rows),
      .plan_i           (plan),
      .plan_done_i      (plan_done),
      .stream_status_i  (stream_status_i),
      .part_records_i   (part_records),
      .part_required_i  (part_required),
      .join_start_o     (join_start),
      .join_event_o     (join_event),
      .join_pass_o      (join_pass),
      .join_done_i      (join_done),
      .join_step_i      (join_step)
  );

  opw_sched_stage u_stage (
      .clk_i            (clk_i),
      .rst_sync_ni      (rst_sync_ni),
      .load_i           (load),
      .load_step_i      (load_step),
      .load_cont_i      (load_cont),
      .desc_rdata_i     (desc_rdata),
      .stage_o          (stage),
      .head_o           (head),
      .level_i          (load_level),
      .merge_calc_i     (merge_calc),
      .sel_i            (sel),
      .ctx_i            (ctx),
      .leaf_plan_o      (leaves_plan),
      .merge_ways_o     (merge_ways),
      .merge_sets_o     (merge_sets),
      .merge_to_output_o(merge_to_output),
      .merge_out_base_o (merge_out_base),
      .stream_status_i  (stream_status_i),
      .part_done_i      (part_done_i),
      .part_done_valid_i(part_done_valid_i),
      .part_records_o   (part_records),
      .part_required_o  (part_required),
      .join_count_o     (join_count),
      .join_bytes_o     (join_bytes),
      .join_full_o      (join_full)
  );

  opw_sched_join #(
      .Cfg(Cfg)
  ) u_join (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .start_i           (join_start),
      .event_i           (join_event),
      .pass_i            (join_pass),
      .ctx_i             (ctx),
      .join_type_i       (job_of(stage[0]).join_type),
      .scratch_size_i    (job_of(stage[0]).scratch_size),
      .build_table_rows_i(table_of(stage[1]).row_count),
      .part_required_i   (part_required),
      .join_count_i      (join_count),
      .join_bytes_i      (join_bytes),
      .join_full_i       (join_full),
      .head_i            (head),
      .done_o            (join_done),
      .step_o            (join_step)
  );

  // ===========================================================================
  // Submodules
  // ===========================================================================

  opw_sched_table #(
      .Cfg(Cfg)
  ) u_table (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .ready_o           (ready),
      .launch_take_i     (launch_take),
      .launch_job_i      (launch_job),
      .launch_bad_i      (launch_bad),
      .launch_kind_i     (launch_i.header.kind),
      .launch_queue_i    (launch_i.queue_id),
      .sel_i             (sel),
      .seq_phase_we_i    (seq_phase_we),
      .seq_phase_i       (seq_phase),
      .seq_status_we_i   (seq_status_we),
      .seq_status_i      (seq_status),
      .cont_checked_i    (cont_checked),
      .cont_refused_i    (cont_refused),
      .cont_accept_i     (cont_accept),
      .cont_merge_i      (cont_merge),
      .plan_write_i      (plan_write),
      .plan_wide_i       (plan.wide_rungen),
      .plan_class_i      (plan.seg_class),
      .pass_write_i      (seq_pass_we),
      .pass_i            (seq_pass),
      .pass_class_i      (ctx.seg_class),
      .rungen_issue_i    (rungen_issue),
      .rungen_output_i   (single_run),
      .merge_issue_i     (merge_issue),
      .merge_output_i    (merge_to_output),
      .tree_i            (tree_sel),
      .pass_release_i    (pass_release),
      .cont_push_i       (cont_push),
      .record_build_i    (record_build),
      .front_free_i      (front_free),
      .tree_free_i       (tree_free),
      .pool_fit_i        (pool_fit),
      .narrow_fit_i      (narrow_fit),
      .wide_fit_i        (wide_fit),
      .class_fit_i       (class_fit),
      .hjoin_free_i      (hjoin_free),
      .join_stream_free_i(join_stream_free),
      .part_hold_i       (part_hold),
      .part_holder_i     (part_holder),
      .pass_complete_i   (pass_complete),
      .wr_mbox_i         (wr_mbox),
      .cmpl_mbox_i       (cmpl_mbox),
      .retire_mbox_i     (retire_mbox),
      .wr_busy_i         (wr_busy_i),
      .rd_busy_i         (rd_busy_i),
      .abort_queue_i     (abort_queue_i),
      .abort_code_i      (abort_code_i),
      .abort_valid_i     (abort_valid_i),
      .rd_err_i          (rd_err_i),
      .rd_err_valid_i    (rd_err_valid_i),
      .wr_err_i          (wr_err_i),
      .wr_err_valid_i    (wr_err_valid_i),
      .spm_err_i         (spm_err_i),
      .spm_err_valid_i   (spm_err_valid_i),
      .fetch_done_i      (fetch_done),
      .fetch_done_valid_i(fetch_done_valid),
      .scan_done_i       (scan_done_i),
      .scan_done_valid_i (scan_done_valid_i),
      .norm_done_i       (norm_done_i),
      .norm_done_valid_i (norm_done_valid_i),
      .bsort_done_i      (bsort_done_i),
      .bsort_done_valid_i(bsort_done_valid_i),
      .merge_done_i      (merge_done_i),
      .merge_done_valid_i(merge_done_valid_i),
      .filt_done_i       (filt_done_i),
      .filt_done_valid_i (filt_done_valid_i),
      .filt_addr_i       (filt_addr),
      .part_done_i       (part_done_i),
      .part_done_valid_i (part_done_valid_i),
      .hjoin_done_i      (hjoin_done_i),
      .hjoin_done_valid_i(hjoin_done_valid_i),
      .hjoin_done_addr_i (hjoin_done_addr_i),
      .wr_rsp_valid_i    (wr_rsp_valid_i),
      .wr_rsp_i          (wr_rsp_i),
      .cmpl_rsp_i        (cmpl_rsp_i),
      .cmpl_rsp_valid_i  (cmpl_rsp_valid_i),
      .retire_take_i     (retire_take),
      .retire_job_i      (retire_o.job),
      .phase_o           (phase),
      .sel_kind_o        (sel_kind),
      .sel_status_o      (sel_status),
      .resume_o          (resume),
      .sel_resume_o      (sel_resume),
      .sel_cont_resume_o (sel_cont_resume),
      .killed_o          (killed),
      .merge_next_o      (merge_next),
      .pass_o            (pass),
      .out_pass_o        (out_pass),
      .sel_wide_o        (sel_wide),
      .sel_scatter_o     (sel_scatter),
      .tree_o            (tree),
      .running_o         (running),
      .service_o         (service),
      .pick_o            (pick),
      .free_o            (free_onehot),
      .sel_err_addr_o    (sel_err_addr),
      .sel_err_src_o     (sel_err_src),
      .job_kill_o        (job_kill_o)
  );

  opw_sched_fetch u_fetch (
      .clk_i            (clk_i),
      .rst_sync_ni      (rst_sync_ni),
      .cmd_i            (fetch_cmd),
      .cmd_valid_i      (fetch_cmd_valid),
      .cmd_ready_o      (fetch_cmd_ready),
      .done_o           (fetch_done),
      .done_valid_o     (fetch_done_valid),
      .desc_re_i        (desc_re),
      .desc_raddr_i     (desc_raddr),
      .desc_rdata_o     (desc_rdata),
      .rd_req_o         (fetch_rd_req),
      .rd_req_valid_o   (fetch_rd_req_valid),
      .rd_req_ready_i   (fetch_rd_req_ready),
      .rd_rsp_i         (fetch_rd_rsp),
      .rd_rsp_valid_i   (fetch_rd_rsp_valid),
      .rd_rsp_ready_o   (fetch_rd_rsp_ready),
      .cont_beat_valid_o(cont_beat_valid),
      .cont_beat_job_o  (cont_beat_job),
      .cont_beat_index_o(cont_beat_index)
  );

  // ===========================================================================
  // Saved run positions
  // ===========================================================================

  opw_sched_positions u_positions (
      .clk_i       (clk_i),
      .rst_sync_ni (rst_sync_ni),
      .beat_valid_i(cont_beat_valid),
      .beat_job_i  (cont_beat_job),
      .beat_index_i(cont_beat_index),
      .beat_i      (fetch_rd_rsp.data),
      .count_o     (position_count),
      .sum_ok_o    (position_sum_ok),
      .read_i      (position_read),
      .read_job_i  (position_job),
      .read_word_i (position_word),
      .grant_o     (position_grant),
      .data_valid_o(position_valid),
      .data_o      (position_data)
  );

  // The last merge pass of a RESUME whose continuation saved run positions
  always_comb begin
    resume_plan = leaves_plan;
    resume_plan.positional      = sel_cont_resume && merge_to_output &&
        (ctx.cont_pass == ContPassMerge[2:0]);
    resume_plan.position_count = position_count[sel];
    resume_plan.position_sum_ok = position_sum_ok[sel];
  end

  opw_sched_rdmux u_rdmux (
      .clk_i            (clk_i),
      .rst_sync_ni      (rst_sync_ni),
      .fetch_req_i      (fetch_rd_req),
      .fetch_req_valid_i(fetch_rd_req_valid),
      .fetch_req_ready_o(fetch_rd_req_ready),
      .fetch_rsp_o      (fetch_rd_rsp),
      .fetch_rsp_valid_o(fetch_rd_rsp_valid),
      .fetch_rsp_ready_i(fetch_rd_rsp_ready),
      .filt_req_i       (filt_rd_req_i),
      .filt_req_valid_i (filt_rd_req_valid_i),
      .filt_req_ready_o (filt_rd_req_ready_o),
      .filt_rsp_o       (filt_rd_rsp_o),
      .filt_rsp_valid_o (filt_rd_rsp_valid_o),
      .filt_rsp_ready_i (filt_rd_rsp_ready_i),
      .filt_addr_o      (filt_addr),
      .rd_req_o         (rd_req_o),
      .rd_req_valid_o   (rd_req_valid_o),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_rsp_i         (rd_rsp_i),
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_ready_o   (rd_rsp_ready_o)
  );

  opw_sched_res #(
      .Cfg(Cfg)
  ) u_res (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .sel_i             (sel),
      .tree_i            (tree_sel),
      .wide_i            (sel_wide),
      .rungen_issue_i    (rungen_issue),
      .merge_issue_i     (merge_issue),
      .check_issue_i     (check_issue),
      .part_issue_i      (part_issue),
      .scatter_i         (sel_scatter),
      .build_issue_i     (build_issue),
      .probe_issue_i     (probe_issue),
      .unmatched_issue_i (unmatched_issue),
      .records_i         (records),
      .class_i           (ctx.seg_class),
      .release_i         (pass_release),
      .leaf_hold_i       (leaf_hold),
      .leaf_done_i       (leaf_done),
      .job_end_i         (job_end),
      .leaf_plan_i       (resume_plan),
      .killed_i          (killed),
      .running_i         (running),
      .front_mbox_i      (front_mbox),
      .merge_mbox_i      (merge_mbox),
      .front_free_o      (front_free),
      .tree_free_o       (tree_free),
      .pool_fit_o        (pool_fit),
      .narrow_fit_o      (narrow_fit),
      .wide_fit_o        (wide_fit),
      .class_fit_o       (class_fit),
      .hjoin_free_o      (hjoin_free),
      .join_stream_free_o(join_stream_free),
      .class_line_o      (class_line),
      .hjoin_line_o      (hjoin_line),
      .rungen_line_o     (rungen_line),
      .pool_line_o       (pool_line),
      .pass_complete_o   (pass_complete),
      .part_hold_o       (part_hold),
      .part_holder_o     (part_holder),
      .scan_done_i       (scan_done_valid_i),
      .norm_done_i       (norm_done_valid_i),
      .bsort_done_i      (bsort_done_valid_i),
      .filt_done_i       (filt_done_valid_i),
      .part_done_i       (part_done_valid_i),
      .hjoin_done_i      (hjoin_done_valid_i),
      .join_stream_done_i(stream_status_i[StreamJoin].done),
      .merge_done_i      (merge_done_valid_i),
      .stream_done_i     ({stream_status_i[StreamMerge1].done, stream_status_i[StreamMerge0].done}),
      .merge_leaf_o      (merge_leaf_o),
      .merge_leaf_valid_o(merge_leaf_valid_o),
      .merge_leaf_ready_i(merge_leaf_ready_i),
      .position_read_o   (position_read),
      .position_job_o    (position_job),
      .position_word_o   (position_word),
      .position_grant_i  (position_grant),
      .position_valid_i  (position_valid),
      .position_data_i   (position_data),
      .refused_o         (leaves_refused)
  );

  opw_sched_cmd u_cmd (
      .clk_i(clk_i),
      .rst_sync_ni(rst_sync_ni),
      .sel_i(sel),
      .tree_i(tree_sel),
      .ctx_i(ctx),
      .stage_i(stage),
      .rungen_issue_i(rungen_issue),
      .merge_issue_i(merge_issue),
      .check_issue_i(check_issue),
      .part_issue_i(part_issue),
      .scatter_i(sel_scatter),
      .records_i(records),
      .build_issue_i(build_issue),
      .probe_issue_i(probe_issue),
      .unmatched_issue_i(unmatched_issue),
      .class_line_i(class_line),
      .hjoin_line_i(hjoin_line),
      .cont_push_i(cont_push),
      .positions_i(leaf_position_i),
      .ways_i(leaf_ways_i),
      .complete_i(record_build),
      .retire_i(retire_issue),
      .rungen_line_i(rungen_line),
      .pool_line_i(pool_line),
      .merge_ways_i(merge_ways),
      .merge_sets_i(merge_sets),
      .merge_to_output_i(merge_to_output),
      .merge_out_base_i(merge_out_base),
      .cont_beat_i(cont_beat),
      .cont_kind_i(cont_kind),
      .status_i(sel_status),
      .err_addr_i(sel_err_addr),
      .err_src_i(sel_err_src),
      .resume_i(sel_cont_resume),
      .front_mbox_o(front_mbox),
      .merge_mbox_o(merge_mbox),
      .wr_mbox_o(wr_mbox),
      .cmpl_mbox_o(cmpl_mbox),
      .retire_mbox_o(retire_mbox),
      .scan_cmd_o(scan_cmd_o),
      .scan_cmd_valid_o(scan_cmd_valid_o),
      .scan_cmd_ready_i(scan_cmd_ready_i),
      .norm_cmd_o(norm_cmd_o),
      .norm_cmd_valid_o(norm_cmd_valid_o),
      .norm_cmd_ready_i(norm_cmd_ready_i),
      .bsort_cmd_o(bsort_cmd_o),
      .bsort_cmd_valid_o(bsort_cmd_valid_o),
      .bsort_cmd_ready_i(bsort_cmd_ready_i),
      .filt_cmd_o(filt_cmd_o),
      .filt_cmd_valid_o(filt_cmd_valid_o),
      .filt_cmd_ready_i(filt_cmd_ready_i),
      .part_cmd_o(part_cmd_o),
      .part_cmd_valid_o(part_cmd_valid_o),
      .part_cmd_ready_i(part_cmd_ready_i),
      .hjoin_cmd_o(hjoin_cmd_o),
      .hjoin_cmd_valid_o(hjoin_cmd_valid_o),
      .hjoin_cmd_ready_i(hjoin_cmd_ready_i),
      .merge_cmd_o(merge_cmd_o),
      .merge_cmd_valid_o(merge_cmd_valid_o),
      .merge_cmd_ready_i(merge_cmd_ready_i),
      .stream_cfg_o(stream_cfg_o),
      .stream_cfg_valid_o(stream_cfg_valid_o),
      .wr_req_o(wr_req_o),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_ready_i(wr_req_ready_i),
      .cmpl_req_o(cmpl_req_o),
      .cmpl_req_valid_o(cmpl_req_valid_o),
      .cmpl_req_ready_i(cmpl_req_ready_i),
      .retire_o(retire_o),
      .retire_valid_o(retire_valid_o),
      .retire_ready_i(retire_ready_i),
      .retire_take_o(retire_take)
  );

  opw_sched_plan #(
      .Cfg(Cfg)
  ) u_plan (
      .clk_i(clk_i),
      .rst_sync_ni(rst_sync_ni),
      .start_i(plan_start),
      .recount_i(recount),
      .rows_i(plan_rows),
      .kind_i(sel_kind),
      .resume_i(sel_resume),
      .cont_pass_i(32'(ctx.cont_pass)),
      .cont_level_i(ctx.level),
      .job_i(job_of(stage[0])),
      .table_i(table_of(stage[1])),
      .cols_i({
        desc_cols_t'(stage[3][$bits(desc_cols_t)-1:0]),
        desc_cols_t'(stage[2][$bits(desc_cols_t)-1:0])
      }),
      .probe_table_i(table_of(stage[4])),
      .probe_cols_i({
        desc_cols_t'(stage[6][$bits(desc_cols_t)-1:0]),
        desc_cols_t'(stage[5][$bits(desc_cols_t)-1:0])
      }),
      .plan_o(plan),
      .done_o(plan_done)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // A completion goes out only after the job left its engines
  no_kill_at_completion :
  assert property (@(posedge clk_i) disable iff (!rst_sync_ni)
      cmpl_req_valid_o |-> !job_kill_o[cmpl_req_o.job]);

  // opw_wr holds the kill a cycle longer in its input register
  for (genvar j = 0; j < MaxJobs; j++) begin : g_kill_checks
    no_registered_kill_at_completion :
    assert property (@(posedge clk_i) disable iff (!rst_sync_ni)
        cmpl_req_valid_o && cmpl_req_o.job == job_id_t'(j) |-> !$past(job_kill_o[j]));
  end



  retire_of_finishing_job :
  assert property (@(posedge clk_i) disable iff (!rst_sync_ni)
      retire_valid_o |-> phase[retire_o.job] inside {PhRetire, PhRetireWait});
`endif

endmodule
