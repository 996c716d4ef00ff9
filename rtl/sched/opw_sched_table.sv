// =============================================================================
// opw_sched_table.sv : Job table, job errors and service requests
// =============================================================================

module opw_sched_table
  import opw_pkg::*;
  import opw_sched_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic                             clk_i,
    input  logic                             rst_sync_ni,
    output logic                             ready_o,
    // launch
    input  logic                             launch_take_i,
    input  job_id_t                          launch_job_i,
    input  logic                             launch_bad_i,
    input  pkt_type_e                        launch_kind_i,
    input  queue_id_t                        launch_queue_i,
    // sequencer
    input  job_id_t                          sel_i,
    input  logic                             seq_phase_we_i,
    input  phase_e                           seq_phase_i,
    input  logic                             seq_status_we_i,
    input  status_e                          seq_status_i,
    input  logic                             cont_checked_i,
    input  logic                             cont_refused_i,
    input  logic                             cont_accept_i,
    input  logic                             cont_merge_i,
    input  logic                             plan_write_i,
    input  logic                             plan_wide_i,
    input  logic         [SegClassWidth-1:0] plan_class_i,
    input  logic                             pass_write_i,
    input  pass_e                            pass_i,
    input  logic         [SegClassWidth-1:0] pass_class_i,
    input  logic                             rungen_issue_i,
    input  logic                             rungen_output_i,
    input  logic                             merge_issue_i,
    input  logic                             merge_output_i,
    input  logic                             tree_i,
    input  logic                             pass_release_i,
    input  logic                             cont_push_i,
    input  logic                             record_build_i,
    // resources
    input  logic                             front_free_i,
    input  logic         [     NumTrees-1:0] tree_free_i,
    input  logic                             pool_fit_i,
    input  logic                             narrow_fit_i,
    input  logic                             wide_fit_i,
    input  logic         [NumSegClasses-1:0] class_fit_i,
    input  logic                             hjoin_free_i,
    input  logic                             join_stream_free_i,
    input  logic                             part_hold_i,
    input  job_id_t                          part_holder_i,
    input  job_mask_t                        pass_complete_i,
    input  logic                             wr_mbox_i,
    input  logic                             cmpl_mbox_i,
    input  logic                             retire_mbox_i,
    input  job_mask_t                        wr_busy_i,
    input  job_mask_t                        rd_busy_i,
    // events
    input  queue_id_t                        abort_queue_i,
    input  status_e                          abort_code_i,
    input  logic                             abort_valid_i,
    input  job_err_t                         rd_err_i,
    input  logic                             rd_err_valid_i,
    input  job_err_t                         wr_err_i,
    input  logic                             wr_err_valid_i,
    // The scratchpad error is logged without an address
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_err_t                         spm_err_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             spm_err_valid_i,
    input  fetch_done_t                      fetch_done_i,
    input  logic                             fetch_done_valid_i,
    input  engine_done_t                     scan_done_i,
    input  logic                             scan_done_valid_i,
    input  engine_done_t                     norm_done_i,
    input  logic                             norm_done_valid_i,
    input  engine_done_t                     bsort_done_i,
    input  logic                             bsort_done_valid_i,
    input  engine_done_t [     NumTrees-1:0] merge_done_i,
    input  logic         [     NumTrees-1:0] merge_done_valid_i,
    input  engine_done_t                     filt_done_i,
    input  logic                             filt_done_valid_i,
    input  addr_t                            filt_addr_i,
    // The counts of a partition pass are read by the sequencer
    /* verilator lint_off UNUSEDSIGNAL */
    input  part_done_t                       part_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             part_done_valid_i,
    input  engine_done_t                     hjoin_done_i,
    input  logic                             hjoin_done_valid_i,
    input  addr_t                            hjoin_done_addr_i,
    input  logic                             wr_rsp_valid_i,
    input  wr_ctrl_rsp_t                     wr_rsp_i,
    input  cmpl_rsp_t                        cmpl_rsp_i,
    input  logic                             cmpl_rsp_valid_i,
    input  logic                             retire_take_i,
    input  job_id_t                          retire_job_i,
    // state seen by the sequencer
    output phase_e       [      MaxJobs-1:0] phase_o,
    output pkt_type_e                        sel_kind_o,
    output status_e                          sel_status_o,
    output job_mask_t                        resume_o,
    output logic                             sel_resume_o,
    output logic                             sel_cont_resume_o,
    output job_mask_t                        killed_o,
    output job_mask_t                        merge_next_o,
    output pass_e        [      MaxJobs-1:0] pass_o,
    output job_mask_t                        out_pass_o,
    output logic                             sel_wide_o,
    output logic                             sel_scatter_o,
    output job_mask_t                        tree_o,
    output job_mask_t                        running_o,
    output job_mask_t                        service_o,
    output job_mask_t                        pick_o,
    output job_mask_t                        free_o,
    output addr_t                            sel_err_addr_o,
    output err_src_e                         sel_err_src_o,
    output job_mask_t                        job_kill_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned NumJobs = (Cfg.NumJobs < MaxJobs) ? Cfg.NumJobs : MaxJobs;

  // ===========================================================================
  // Job table state
  // ===========================================================================

  phase_e phase_q[MaxJobs];
  pkt_type_e kind_q[MaxJobs];
  status_e status_q[MaxJobs];
  queue_id_t queue_q[MaxJobs];
  logic [MaxJobs-1:0] resume_q;
  logic [MaxJobs-1:0] cont_ok_q;  // the continuation of a RESUME passed its check
  logic [MaxJobs-1:0] killed_q;
  logic [MaxJobs-1:0] built_q;
  logic [MaxJobs-1:0] kill_passed_q;  // kill held in the input register of every engine
  logic [MaxJobs-1:0] kill_passed;
  logic [MaxJobs-1:0] merge_next_q;  // next or current pass is a merge
  logic [MaxJobs-1:0] out_pass_q;  // current pass writes the output region
  logic [MaxJobs-1:0] wide_q;
  pass_e pass_q[MaxJobs];
  logic [SegClassWidth-1:0] class_q[MaxJobs];
  logic [MaxJobs-1:0] cont_error_q;
  logic [3:0] cont_count_q[MaxJobs];
  addr_t err_addr_q[MaxJobs];
  err_src_e err_src_q[MaxJobs];
  logic [MaxJobs-1:0][MaxJobs-1:0] older_q;  // [i][j]: job i is older than job j

  logic [MaxJobs-1:0] valid;
  logic [MaxJobs-1:0] finishing;
  logic [MaxJobs-1:0] running;

  always_comb begin
    for (int j = 0; j < MaxJobs; j++) begin
      running[j]   = (phase_q[j] == PhRunning);
      valid[j]     = (phase_q[j] != PhFree);
      finishing[j] = (phase_q[j] inside {PhComplete, PhCmplWait, PhRetire, PhRetireWait});
    end
  end

  // Ready outputs stay low while in reset
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign ready_o = ready_q;

  logic cont_response;

  assign cont_response = wr_rsp_valid_i && ready_q;

  // ===========================================================================
  // Service requests
  // ===========================================================================

  logic [MaxJobs-1:0] wants_front;
  logic [MaxJobs-1:0] service;
  logic [MaxJobs-1:0] service_q;
  logic [MaxJobs-1:0] tree_q;

  // A build counts as waiting only while the hash-join engine is free, so that
  // a job holding the engine between its passes is never held back by it.
  // Likewise a histogram counts only while the partitioner keeps no histogram
  // of another job, because that job must run its scatter to release it.
  always_comb begin
    for (int j = 0; j < MaxJobs; j++) begin
      unique case (pass_q[j])
        PassSort:      wants_front[j] = !merge_next_q[j];
        PassHistogram: wants_front[j] = !(part_hold_i && part_holder_i != job_id_t'(j));
        PassBuild:     wants_front[j] = hjoin_free_i;
        PassUnmatched: wants_front[j] = 1'b0;
        default:       wants_front[j] = 1'b1;
      endcase
      wants_front[j] &= (phase_q[j] == PhReady) && !killed_q[j];
    end

    // An older job waiting for the front end holds back every younger pass,
    // so that merge passes of later jobs cannot starve it
    for (int j = 0; j < MaxJobs; j++) begin
      logic blocked;
      logic startable;
      logic fit;
      blocked = |(wants_front & older_q_column(job_id_t'(j)));
      fit     = class_fit_i[class_q[j]];
      unique case (pass_q[j])
        PassCheck: startable = front_free_i;
        PassHistogram:
        startable = front_free_i && fit && !(part_hold_i && part_holder_i != job_id_t'(j));
        PassScatter: startable = front_free_i && fit;
        PassBuild: startable = front_free_i && hjoin_free_i && fit;
        PassProbe: startable = front_free_i && !wr_busy_i[j];
        PassUnmatched: startable = join_stream_free_i && !wr_busy_i[j];
        default: begin
          if (merge_next_q[j]) begin
            startable = (|tree_free_i) && pool_fit_i && !wr_busy_i[j];
          end else begin
            startable = front_free_i && (&tree_free_i) && (wide_q[j] ? wide_fit_i : narrow_fit_i);
          end
        end
      endcase
      unique case (phase_q[j])
        PhContDone, PhDescDone, PhHeadDone: service[j] = 1'b1;
        PhPassDone: service[j] = kill_passed[j];
        PhReady: service[j] = killed_q[j] || (startable && !blocked);
        PhSuspend: service[j] = !wr_mbox_i;
        PhHeadWait: service[j] = killed_q[j] || !wr_busy_i[j];
        PhComplete: service[j] = !cmpl_mbox_i && !rd_busy_i[j] && !wr_busy_i[j];
        PhRetire: service[j] = !retire_mbox_i;
        default: service[j] = 1'b0;
      endcase
    end
  end

  function automatic logic [MaxJobs-1:0] older_q_column(job_id_t j);
    logic [MaxJobs-1:0] column;
    for (int i = 0; i < MaxJobs; i++) column[i] = older_q[i][j];
    return column;
  endfunction

  // Oldest job of a request mask
  function automatic logic [MaxJobs-1:0] oldest(logic [MaxJobs-1:0] request);
    logic [MaxJobs-1:0] pick;
    for (int j = 0; j < MaxJobs; j++) begin
      pick[j] = request[j] && !(|(request & older_q_column(job_id_t'(j))));
    end
    return pick;
  endfunction


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) service_q <= '0;
    else service_q <= service;
  end

  logic [MaxJobs-1:0] free_onehot;

  always_comb begin
    free_onehot = '0;
    for (int j = NumJobs - 1; j >= 0; j--) begin
      if (!valid[j]) free_onehot = MaxJobs'(1) << j;
    end
  end

  // ===========================================================================
  // Job table updates
  // ===========================================================================

  // Job errors end the job, first error wins
  function automatic logic kill_hit(job_id_t job, logic hit_valid, job_id_t j);
    return hit_valid && (job == j);
  endfunction

  // Error sources of each job
  job_mask_t               kill;
  status_e   [MaxJobs-1:0] kill_status;
  addr_t     [MaxJobs-1:0] kill_addr;
  phase_e    [MaxJobs-1:0] phase_now;

  always_comb begin
    for (int j = 0; j < MaxJobs; j++) begin
      // Sequencer writes land a cycle late, so the events below act on
      // the phase that is being written
      phase_now[j]   = (seq_phase_we_i && sel_i == job_id_t'(j)) ? seq_phase_i : phase_q[j];

      kill[j]        = 1'b0;
      kill_status[j] = StatusMemoryError;
      kill_addr[j]   = '0;
      if (abort_valid_i && ready_q && queue_q[j] == abort_queue_i) begin
        kill[j]        = 1'b1;
        kill_status[j] = abort_code_i;
      end
      if (kill_hit(spm_err_i.job, spm_err_valid_i && ready_q, job_id_t'(j))) begin
        kill[j]        = 1'b1;
        kill_status[j] = spm_err_i.code;
        kill_addr[j]   = '0;
      end
      if (kill_hit(wr_err_i.job, wr_err_valid_i && ready_q, job_id_t'(j))) begin
        kill[j]        = 1'b1;
        kill_status[j] = wr_err_i.code;
        kill_addr[j]   = wr_err_i.addr;
      end
      if (kill_hit(rd_err_i.job, rd_err_valid_i && ready_q, job_id_t'(j))) begin
        kill[j]        = 1'b1;
        kill_status[j] = rd_err_i.code;
        kill_addr[j]   = rd_err_i.addr;
      end
      if (fetch_done_valid_i && fetch_done_i.error && fetch_done_i.job == job_id_t'(j)) begin
        kill[j]        = 1'b1;
        kill_status[j] = StatusMemoryError;
        kill_addr[j]   = fetch_done_i.error_addr;
      end
      for (int t = 0; t < NumTrees; t++) begin
        if (merge_done_valid_i[t] && merge_done_i[t].status != StatusOk &&
            merge_done_i[t].job == job_id_t'(j)) begin
          kill[j]        = 1'b1;
          kill_status[j] = merge_done_i[t].status;
          kill_addr[j]   = '0;
        end
      end
      if (scan_done_valid_i && scan_done_i.status != StatusOk &&
          scan_done_i.job == job_id_t'(j)) begin
        kill[j]        = 1'b1;
        kill_status[j] = scan_done_i.status;
        kill_addr[j]   = '0;
      end
      if (norm_done_valid_i && norm_done_i.status != StatusOk &&
          norm_done_i.job == job_id_t'(j)) begin
        kill[j]        = 1'b1;
        kill_status[j] = norm_done_i.status;
        kill_addr[j]   = '0;
      end
      if (bsort_done_valid_i && bsort_done_i.status != StatusOk &&
          bsort_done_i.job == job_id_t'(j)) begin
        kill[j]        = 1'b1;
        kill_status[j] = bsort_done_i.status;
        kill_addr[j]   = '0;
      end
      if (filt_done_valid_i && filt_done_i.status != StatusOk &&
          filt_done_i.job == job_id_t'(j)) begin
        kill[j]        = 1'b1;
        kill_status[j] = filt_done_i.status;
        kill_addr[j]   = filt_addr_i;
      end
      if (part_done_valid_i && part_done_i.status != StatusOk &&
          part_done_i.job == job_id_t'(j)) begin
        kill[j]        = 1'b1;
        kill_status[j] = part_done_i.status;
        kill_addr[j]   = '0;
      end
      if (hjoin_done_valid_i && hjoin_done_i.status != StatusOk &&
          hjoin_done_i.job == job_id_t'(j)) begin
        kill[j]        = 1'b1;
        kill_status[j] = hjoin_done_i.status;
        kill_addr[j]   = hjoin_done_addr_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < MaxJobs; j++) begin
        phase_q[j]      <= PhFree;
        kind_q[j]       <= PktInvalid;
        status_q[j]     <= StatusOk;
        queue_q[j]      <= '0;
        cont_count_q[j] <= '0;
        err_addr_q[j]   <= '0;
        err_src_q[j]    <= ErrFromStatus;
        pass_q[j]       <= PassSort;
        class_q[j]      <= '0;
      end
      resume_q     <= '0;
      cont_ok_q    <= '0;
      killed_q     <= '0;
      built_q      <= '0;
      merge_next_q <= '0;
      out_pass_q   <= '0;
      wide_q       <= '0;
      tree_q       <= '0;
      cont_error_q <= '0;
      older_q      <= '0;
    end else begin
      for (int j = 0; j < MaxJobs; j++) begin
        phase_q[j] <= phase_now[j];
        if (seq_status_we_i && sel_i == job_id_t'(j) && !killed_q[j]) status_q[j] <= seq_status_i;

        // A job waiting for its completion record still takes the error. Once
        // the record is built its status is final, also in the cycle before
        // the sequencer's phase write lands, so the retire reports the status
        // that the record carries.
        if (record_build_i && sel_i == job_id_t'(j)) built_q[j] <= 1'b1;

        if (kill[j] && valid[j] && !killed_q[j] && !built_q[j]
            && !(record_build_i && sel_i == job_id_t'(j))
            && (!finishing[j] || phase_q[j] == PhComplete)) begin
          killed_q[j]   <= 1'b1;
          status_q[j]   <= kill_status[j];
          err_addr_q[j] <= kill_addr[j];
          err_src_q[j]  <= ErrLogged;
        end

        // Continuation writes in flight
        if (cont_push_i && sel_i == job_id_t'(j)) begin
          if (!(cont_response && wr_rsp_i.tag == QueueIdWidth'(j))) begin
            cont_count_q[j] <= cont_count_q[j] + 4'd1;
          end
        end else if (cont_response && wr_rsp_i.tag == QueueIdWidth'(j)) begin
          cont_count_q[j] <= cont_count_q[j] - 4'd1;
        end
        if (cont_response && wr_rsp_i.tag == QueueIdWidth'(j) && wr_rsp_i.error) begin
          cont_error_q[j] <= 1'b1;
        end

        // Progress without the sequencer
        unique case (phase_now[j])
          PhFetch: begin
            if (fetch_done_valid_i && fetch_done_i.job == job_id_t'(j)) begin
              phase_q[j] <= fetch_done_i.head ? PhHeadDone :
                  fetch_done_i.cont ? PhContDone : PhDescDone;
            end
          end
          PhRunning: begin
            if (pass_complete_i[j] && kill_passed[j]) phase_q[j] <= PhPassDone;
          end
          PhSuspendWait: begin
            if (cont_count_q[j] == '0) begin
              phase_q[j] <= PhComplete;
              if (!killed_q[j] && !kill[j]) begin
                status_q[j]  <= cont_error_q[j] ? StatusMemoryError : StatusSuspended;
                err_src_q[j] <= ErrContinuation;
              end
            end
          end
          PhDrain: begin
            if (!wr_busy_i[j] && !rd_busy_i[j]) phase_q[j] <= PhComplete;
          end
          PhCmplWait: begin
            if (cmpl_rsp_valid_i && cmpl_rsp_i.job == job_id_t'(j)) begin
              phase_q[j] <= PhRetire;

              // The job keeps its own outcome, so both errors are logged
              if (cmpl_rsp_i.error) err_src_q[j] <= with_cmpl_error(err_src_q[j]);
            end
          end
          PhRetireWait: begin
            if (retire_take_i && retire_job_i == job_id_t'(j)) begin
              phase_q[j] <= PhFree;
            end
          end
          default: ;
        endcase


        // Age: every job already in the table is older than a new one
        if (launch_take_i && launch_job_i == job_id_t'(j)) begin
          phase_q[j]      <= launch_bad_i ? PhComplete : PhFetch;
          kind_q[j]       <= launch_kind_i;
          status_q[j]     <= launch_bad_i ? StatusInvalidDescriptor : StatusOk;
          queue_q[j]      <= launch_queue_i;
          resume_q[j]     <= (launch_kind_i == PktResume);
          cont_ok_q[j]    <= 1'b0;
          killed_q[j]     <= 1'b0;
          built_q[j]      <= 1'b0;
          merge_next_q[j] <= 1'b0;
          out_pass_q[j]   <= 1'b0;
          cont_error_q[j] <= 1'b0;
          err_src_q[j]    <= ErrFromStatus;
          for (int i = 0; i < MaxJobs; i++) begin
            older_q[i][j] <= valid[i];
            older_q[j][i] <= 1'b0;
          end
        end
      end

      // Flags set by the sequencer
      if (cont_checked_i) cont_ok_q[sel_i] <= 1'b1;
      if (cont_refused_i) cont_ok_q[sel_i] <= 1'b0;
      if (cont_accept_i) begin
        merge_next_q[sel_i] <= cont_merge_i;
      end
      if (pass_write_i) begin
        pass_q[sel_i]  <= pass_i;
        class_q[sel_i] <= pass_class_i;
      end
      if (plan_write_i) begin
        wide_q[sel_i]  <= plan_wide_i;
        class_q[sel_i] <= plan_class_i;
        if (!resume_q[sel_i]) merge_next_q[sel_i] <= 1'b0;
      end
      if (rungen_issue_i) begin
        out_pass_q[sel_i] <= rungen_output_i;
        tree_q[sel_i]     <= 1'b1;
      end
      if (merge_issue_i) begin
        out_pass_q[sel_i] <= merge_output_i;
        tree_q[sel_i]     <= tree_i;
      end
      if (pass_release_i && pass_q[sel_i] == PassSort) begin
        if (!killed_q[sel_i] && !out_pass_q[sel_i]) merge_next_q[sel_i] <= 1'b1;
      end
    end
  end

  // Kill is held while the job still has engines or writes in flight, and
  // dropped before its completion record so that opw_wr does not discard it
  always_comb begin
    for (int j = 0; j < MaxJobs; j++) begin
      job_kill_o[j] = killed_q[j] && (phase_q[j] inside {PhRunning, PhPassDone, PhDrain});
    end
  end

  // Engines register the kill at their input and may still apply it a cycle
  // after this output, so a killed job keeps its engines until then
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) kill_passed_q <= '0;
    else kill_passed_q <= job_kill_o;
  end

  assign kill_passed = ~killed_q | kill_passed_q;


  assign pick_o = oldest(service_q);

  always_comb begin
    for (int j = 0; j < MaxJobs; j++) begin
      phase_o[j] = phase_q[j];
      pass_o[j]  = pass_q[j];
    end
  end

  // Fields of the job selected by the sequencer
  assign sel_kind_o        = kind_q[sel_i];
  assign sel_status_o      = status_q[sel_i];
  assign sel_err_addr_o    = err_addr_q[sel_i];
  assign sel_err_src_o     = err_src_q[sel_i];
  assign sel_resume_o      = resume_q[sel_i];
  assign sel_cont_resume_o = resume_q[sel_i] && cont_ok_q[sel_i];
  assign sel_wide_o        = wide_q[sel_i];
  assign sel_scatter_o     = pass_q[sel_i] == PassScatter;

  assign resume_o          = resume_q;
  assign killed_o          = killed_q;
  assign merge_next_o      = merge_next_q;
  assign out_pass_o        = out_pass_q;
  assign tree_o            = tree_q;
  assign running_o         = running;
  assign service_o         = service_q;
  assign free_o            = free_onehot;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  launch_into_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_take_i |-> !valid[launch_job_i]);

  oldest_is_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) service_q != '0 |-> $onehot(pick_o));

  age_antisymmetric :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (older_q[0][1] && older_q[1][0]) == 1'b0);

  kill_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (job_kill_o & ~valid) == '0);

  status_e built_status_q[MaxJobs];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < MaxJobs; j++) begin
      if (record_build_i && sel_i == job_id_t'(j)) built_status_q[j] <= status_q[j];
    end
  end

  for (genvar j = 0; j < MaxJobs; j++) begin : gen_built_checks
    status_final_once_built :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      built_q[j] |-> status_q[j] == built_status_q[j]);
  end
`endif

endmodule
