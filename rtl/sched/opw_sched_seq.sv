// =============================================================================
// opw_sched_seq.sv : Job sequencer and pass steps
// =============================================================================

module opw_sched_seq
  import opw_pkg::*;
  import opw_sched_pkg::*;
#(
    localparam int unsigned DescAddrWidth = $clog2(MaxJobs * DescBeats)
) (
    input  logic                               clk_i,
    input  logic                               rst_sync_ni,
    // opw_cmdq
    input  launch_t                            launch_i,
    input  logic                               launch_valid_i,
    output logic                               launch_ready_o,
    // job table
    input  logic                               ready_i,
    input  phase_e         [      MaxJobs-1:0] phase_i,
    input  job_mask_t                          resume_i,
    input  job_mask_t                          killed_i,
    input  job_mask_t                          merge_next_i,
    input  pass_e          [      MaxJobs-1:0] pass_i,
    input  job_mask_t                          out_pass_i,
    input  job_mask_t                          tree_i,
    input  job_mask_t                          service_i,
    input  job_mask_t                          pick_i,
    input  job_mask_t                          free_i,
    output logic                               launch_take_o,
    output job_id_t                            launch_job_o,
    output logic                               launch_bad_o,
    output logic                               phase_we_o,
    output phase_e                             phase_o,
    output logic                               status_we_o,
    output status_e                            status_o,
    output logic                               pass_we_o,
    output pass_e                              pass_o,
    output logic                               cont_checked_o,
    output logic                               cont_accept_o,
    output logic                               cont_merge_o,
    output logic                               plan_write_o,
    output logic                               pass_release_o,
    output logic                               leaf_hold_o,
    output logic                               leaf_done_o,
    input  logic           [     NumTrees-1:0] leaves_refused_i,
    output logic                               cont_refused_o,
    output logic                               complete_o,
    output logic                               retire_issue_o,
    // selected job
    output job_id_t                            sel_o,
    output logic                               tree_sel_o,
    output job_ctx_t                           ctx_o,
    output logic                               single_run_o,
    output logic           [RunLevelWidth-1:0] level_o,
    // pass issue
    input  logic                               wr_mbox_i,
    input  logic                               wr_req_ready_i,
    input  logic                               merge0_free_i,
    output logic                               rungen_issue_o,
    output logic                               merge_issue_o,
    output logic                               check_issue_o,
    output logic                               part_issue_o,
    output logic                               build_issue_o,
    output logic                               probe_issue_o,
    output logic                               unmatched_issue_o,
    output logic                               records_o,
    output logic                               job_end_o,
    output logic                               cont_push_o,
    output logic           [              2:0] cont_beat_o,
    output logic           [             31:0] cont_kind_o,
    output logic                               merge_calc_o,
    output rec_dest_e                          rec_dest_o,
    output logic                               rec_raw_o,
    // descriptor fetch
    output fetch_cmd_t                         fetch_cmd_o,
    output logic                               fetch_cmd_valid_o,
    input  logic                               fetch_cmd_ready_i,
    output logic                               desc_re_o,
    output logic           [DescAddrWidth-1:0] desc_raddr_o,
    output logic                               load_o,
    output logic           [              3:0] load_step_o,
    output logic                               load_cont_o,
    // Only the job fields and the row count of the first two descriptor
    // beats are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t                              job_beat_i,
    input  beat_t                              table_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // plan
    output logic                               plan_start_o,
    output logic                               recount_o,
    output logic           [             63:0] plan_rows_o,
    // The allocation fields of the plan and the status of a partition pass
    // are read by the job table
    /* verilator lint_off UNUSEDSIGNAL */
    input  plan_t                              plan_i,
    input  logic                               plan_done_i,
    // pass results
    input  stream_status_t [   NumStreams-1:0] stream_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [             63:0] part_records_i,
    input  logic           [             63:0] part_required_i,
    // JOIN steps
    output logic                               join_start_o,
    output join_event_e                        join_event_o,
    output pass_e                              join_pass_o,
    input  logic                               join_done_i,
    input  join_step_t                         join_step_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned ContWrites = DescBeats;

  typedef enum logic [4:0] {
    SeqIdle,
    SeqLoad,
    SeqCont,
    SeqPlan,
    SeqRunGen,
    SeqMergeCalc,
    SeqMergeIssue,
    SeqIssue,
    SeqPassDone,
    SeqRecount,
    SeqSuspend,
    SeqComplete,
    SeqRetire,
    SeqWrite,
    SeqSettle,
    SeqJoinStart,
    SeqJoinWait,
    SeqHead
  } seq_e;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  seq_e              seq_q;
  logic              settle_q;
  job_id_t           sel_q;
  phase_e            routine_q;
  logic        [3:0] load_q;
  job_ctx_t          ctx_q;
  logic              tree_sel_q;
  logic        [2:0] beat_q;
  logic              job_end_q;
  logic              recount_q;
  rec_dest_e         rec_dest_q;
  logic              rec_raw_q;
  join_event_e       join_event_q;

  logic              ctx_re;
  job_ctx_t          ctx_rdata;

  fetch_cmd_t        fetch_cmd;
  logic              fetch_cmd_valid;

  logic              plan_start;

  logic              cont_good;

  // Phase and flag writes from the sequencer
  logic              seq_phase_we;
  phase_e            seq_phase;
  logic              seq_status_we;
  status_e           seq_status;
  logic              seq_pass_we;
  pass_e             seq_pass;

  // Only the op, join type and filter count of the job beat are read here
  /* verilator lint_off UNUSEDSIGNAL */
  desc_job_t         stage_job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign stage_job = job_of(job_beat_i);
  assign rungen_issue_o = (seq_q == SeqRunGen);
  assign merge_issue_o = (seq_q == SeqMergeIssue);
  assign check_issue_o = (seq_q == SeqIssue) && (pass_i[sel_q] == PassCheck);
  assign part_issue_o = (seq_q == SeqIssue) && (pass_i[sel_q] inside {PassHistogram, PassScatter});
  assign build_issue_o = (seq_q == SeqIssue) && (pass_i[sel_q] == PassBuild);
  assign probe_issue_o = (seq_q == SeqIssue) && (pass_i[sel_q] == PassProbe);
  assign unmatched_issue_o = (seq_q == SeqIssue) && (pass_i[sel_q] == PassUnmatched);

  // Passes of a partitioned JOIN after level 1 read records, not columns
  assign records_o = ctx_q.walk.split &&
      (ctx_q.walk.sub || (pass_i[sel_q] inside {PassBuild, PassProbe}));

  always_comb begin
    unique case (pass_i[sel_q])
      PassHistogram: cont_kind_o = ContPassPartition;
      PassProbe:     cont_kind_o = ContPassProbe;
      PassUnmatched: cont_kind_o = ContPassUnmatched;
      default:       cont_kind_o = merge_next_i[sel_q] ? ContPassMerge : ContPassRunGen;
    endcase
  end

  // The merge level of a resumed SORT counts the records its runs hold
  assign plan_rows_o = recount_q ? ctx_q.rows :
      (resume_i[sel_q] && merge_next_i[sel_q]) ? ctx_q.cursor : table_of(
      table_beat_i
  ).row_count;

  function automatic pass_e first_pass(pkt_type_e op);
    unique case (op)
      PktPartition: return PassHistogram;
      PktJoin:      return PassBuild;
      default:      return PassSort;
    endcase
  endfunction
  assign cont_push_o     = (seq_q == SeqSuspend) && !killed_i[sel_q] &&
      (ctx_q.continuation_addr != '0) && (!wr_mbox_i || wr_req_ready_i);

  // A refused resume leaves the HELD counts as they are. The continuation
  // counts as accepted only in the cycle its fields are loaded, never for a
  // job that was killed or whose continuation failed its check. The job
  // table takes the flag a cycle later, while sel_o still names the job,
  // so that the check of the continuation beat ends at a flop.
  logic merge_refused;
  logic cont_loaded;
  logic cont_loaded_q;
  assign cont_loaded = (seq_q == SeqCont) && cont_good && !killed_i[sel_q] && fetch_cmd_ready_i;
  assign merge_refused = (cont_kind_o == ContPassMerge) && leaves_refused_i[tree_sel_q];
  assign cont_refused_o = (seq_q == SeqPassDone) && !killed_i[sel_q] && out_pass_i[sel_q] &&
      (stage_job.op == PktSort) && merge_refused ||
      (seq_q == SeqJoinWait) && join_done_i && join_step_i.refused ||
      (seq_q == SeqPlan) && plan_done_i && plan_i.cont_refused;

  // Run positions of a merge pass that suspends
  assign leaf_hold_o = (seq_q == SeqPassDone) && !killed_i[sel_q] && (stage_job.op == PktSort) &&
      out_pass_i[sel_q] && (cont_kind_o == ContPassMerge) && stream_status_i[tree_sel_q].full;
  assign leaf_done_o = (seq_q == SeqSuspend) && (killed_i[sel_q] ||
      (ctx_q.continuation_addr == '0) || (cont_push_o && beat_q == 3'(ContWrites - 1)));

  assign launch_ready_o = ready_i && (seq_q == SeqIdle) && (service_i == '0) &&
      (|free_i) && fetch_cmd_ready_i;
  assign launch_take_o = launch_valid_i && launch_ready_o;

  opw_sched_ctx u_ctx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .launch_i     (launch_i),
      .launch_take_i(launch_take_o),
      .free_i       (free_i),
      .launch_job_o (launch_job_o),
      .launch_bad_o (launch_bad_o),
      .write_i      (seq_q == SeqWrite),
      .write_job_i  (sel_q),
      .write_ctx_i  (ctx_q),
      .read_i       (ctx_re),
      .read_job_i   (encode_job(pick_i)),
      .read_ctx_o   (ctx_rdata),
      .idle_i       (seq_q == SeqIdle),
      .cont_i       (seq_q == SeqCont),
      .head_i       (seq_q == SeqHead),
      .sel_killed_i (killed_i[sel_q]),
      .cont_beat_i  (job_beat_i),
      .cont_good_o  (cont_good),
      .fetch_cmd_o  (fetch_cmd),
      .fetch_valid_o(fetch_cmd_valid)
  );

  // Region ends of a saved partition walk, as byte offsets until the
  // descriptor gives scratch_base
  function automatic addr_t region_offset(beat_t beat, int unsigned k);
    return addr_t'({beat[ContRegionLsb+k*ContOffsetWidth+:ContOffsetWidth], 6'd0});
  endfunction

  // Context and descriptor reads

  always_comb begin
    ctx_re       = (seq_q == SeqIdle) && (service_i != '0);
    desc_re_o    = (seq_q == SeqLoad) && (load_q < ((routine_q == PhHeadDone) ? 4'd8 : 4'd7));
    desc_raddr_o = {sel_q, (routine_q == PhContDone) ? ContBeat : load_q[2:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q         <= SeqIdle;
      sel_q         <= '0;
      routine_q     <= PhFree;
      load_q        <= '0;
      beat_q        <= '0;
      tree_sel_q    <= 1'b0;
      seq_phase_we  <= 1'b0;
      seq_phase     <= PhFree;
      seq_status_we <= 1'b0;
      seq_status    <= StatusOk;
      plan_start    <= 1'b0;
      settle_q      <= 1'b0;
      ctx_q         <= '0;
      seq_pass_we   <= 1'b0;
      seq_pass      <= PassSort;
      job_end_q     <= 1'b0;
      recount_q     <= 1'b0;
      rec_dest_q    <= RecToBsort;
      rec_raw_q     <= 1'b0;
      join_event_q  <= JoinBegin;
      cont_loaded_q <= 1'b0;
    end else begin
      cont_loaded_q <= cont_loaded;
      seq_phase_we  <= 1'b0;
      seq_status_we <= 1'b0;
      seq_pass_we   <= 1'b0;
      plan_start    <= 1'b0;
      job_end_q     <= 1'b0;
      if (rungen_issue_o) rec_dest_q <= RecToBsort;
      if (part_issue_o) rec_dest_q <= RecToPart;
      if (build_issue_o || probe_issue_o) rec_dest_q <= RecToHjoin;
      if (rungen_issue_o || part_issue_o || build_issue_o || probe_issue_o) rec_raw_q <= records_o;
      unique case (seq_q)
        SeqIdle: begin
          if (service_i != '0) begin
            sel_q      <= encode_job(pick_i);
            tree_sel_q <= tree_i[encode_job(pick_i)];
            routine_q  <= phase_i[encode_job(pick_i)];
            load_q     <= '0;
            seq_q      <= SeqLoad;
          end else if (launch_take_o) begin
            seq_q <= SeqSettle;
          end
        end

        // Context, then descriptor beats 0 to 6 (or the continuation beat).
        // The context read is registered, so the context arrives in step 1
        // and no routine leaves before it.
        SeqLoad: begin
          load_q <= load_q + 4'd1;
          if (load_q == 4'd1) ctx_q <= ctx_rdata;
          if (load_q == 4'd1 && routine_q == PhContDone) begin
            seq_q <= SeqCont;
          end else if (routine_q == PhHeadDone) begin
            if (load_q == 4'd8) begin
              join_event_q <= JoinHead;
              seq_q        <= killed_i[sel_q] ? SeqSettle : SeqJoinStart;
              seq_phase    <= PhDrain;
              seq_phase_we <= killed_i[sel_q];
            end
          end else if (load_q == 4'd7 || load_q == 4'd1 &&
                       !(routine_q inside {PhContDone, PhDescDone, PhPassDone}) &&
                       !(routine_q == PhReady && !(pass_i[sel_q] == PassSort && merge_next_i[sel_q])))
          begin
            seq_q <= SeqSettle;
            unique case (routine_q)
              PhDescDone: begin
                if (killed_i[sel_q]) begin
                  seq_phase    <= PhComplete;
                  seq_phase_we <= 1'b1;
                end else begin
                  plan_start <= 1'b1;
                  seq_q      <= SeqPlan;
                end
              end
              PhReady: begin
                if (killed_i[sel_q]) begin
                  seq_phase    <= PhDrain;
                  seq_phase_we <= 1'b1;
                  job_end_q    <= 1'b1;
                end else if (pass_i[sel_q] != PassSort) begin
                  seq_q <= SeqIssue;
                end else if (merge_next_i[sel_q]) begin
                  seq_q <= SeqMergeCalc;
                end else begin
                  seq_q <= SeqRunGen;
                end
              end
              PhPassDone: seq_q <= SeqPassDone;
              PhSuspend: begin
                beat_q <= '0;
                seq_q  <= SeqSuspend;
              end
              PhComplete: seq_q <= SeqComplete;
              PhHeadWait: begin
                if (killed_i[sel_q]) begin
                  seq_phase    <= PhDrain;
                  seq_phase_we <= 1'b1;
                end else begin
                  seq_q <= SeqHead;
                end
              end
              PhRetire:   seq_q <= SeqRetire;
              default:    seq_q <= SeqSettle;
            endcase
          end
        end

        // RESUME: check the continuation, then fetch the descriptor
        SeqCont: begin
          if (killed_i[sel_q]) begin
            seq_phase    <= PhComplete;
            seq_phase_we <= 1'b1;
            seq_q        <= SeqSettle;
          end else if (!fetch_cmd_valid) begin
            seq_status    <= StatusInvalidDescriptor;
            seq_status_we <= 1'b1;
            seq_phase     <= PhComplete;
            seq_phase_we  <= 1'b1;
            seq_q         <= SeqSettle;
          end else if (fetch_cmd_ready_i) begin
            ctx_q.origin_queue <= queue_id_t'(job_beat_i[63:32]);
            ctx_q.level <= RunLevelWidth'(job_beat_i[127:96]);
            ctx_q.skip <= job_beat_i[191:128];
            ctx_q.cursor <= job_beat_i[255:192];
            ctx_q.probe_muted <= (job_beat_i[95:64] == ContPassUnmatched);
            ctx_q.cont_pass <= job_beat_i[66:64];
            ctx_q.walk.seeking <= 1'b1;
            {ctx_q.walk.jump, ctx_q.walk.bits2, ctx_q.walk.target_sub, ctx_q.walk.target2,
             ctx_q.walk.target1} <= job_beat_i[ContWalkLsb+:ContWalkWidth];
            ctx_q.walk.probe_head1 <= region_offset(job_beat_i, 0);
            ctx_q.walk.end1 <= region_offset(job_beat_i, 1);
            ctx_q.walk.probe_head2 <= region_offset(job_beat_i, 2);
            ctx_q.walk.end2 <= region_offset(job_beat_i, 3);
            seq_phase <= PhFetch;
            seq_phase_we <= 1'b1;
            seq_q <= SeqWrite;
          end
        end

        SeqPlan: begin
          if (plan_done_i) begin
            seq_phase_we       <= 1'b1;
            seq_q              <= SeqWrite;
            ctx_q.scratch_base <= job_of(job_beat_i).scratch_base;
            if (plan_i.status != StatusOk) begin
              seq_status    <= plan_i.status;
              seq_status_we <= 1'b1;
              seq_phase     <= PhComplete;
            end else begin
              seq_phase           <= PhReady;
              seq_pass            <= plan_i.filtered ? PassCheck : first_pass(plan_i.op);
              seq_pass_we         <= 1'b1;
              ctx_q.rows          <= plan_rows_o;
              ctx_q.seg_class     <= plan_i.seg_class;
              ctx_q.shape         <= plan_i.shape;
              ctx_q.out_bytes     <= plan_i.out_bytes;
              ctx_q.blocks        <= plan_i.blocks;
              ctx_q.runs          <= plan_i.runs;
              ctx_q.area_bytes    <= plan_i.area_bytes;
              ctx_q.walk.split    <= plan_i.split;
              ctx_q.walk.capacity <= plan_i.capacity;
              if (plan_i.op == PktJoin && !plan_i.filtered) begin
                seq_phase_we <= 1'b0;
                seq_pass_we  <= 1'b0;
                join_event_q <= JoinBegin;
                seq_q        <= SeqJoinStart;
              end
              if (!resume_i[sel_q]) begin
                ctx_q.level       <= '0;
                ctx_q.skip        <= '0;
                ctx_q.cursor      <= '0;
                ctx_q.probe_muted <= 1'b0;
              end
            end
          end
        end

        SeqRunGen: begin
          tree_sel_q   <= 1'b1;
          seq_phase    <= PhRunning;
          seq_phase_we <= 1'b1;
          seq_q        <= SeqSettle;
        end

        SeqMergeCalc: begin
          tree_sel_q <= !merge0_free_i;
          seq_q      <= SeqMergeIssue;
        end

        SeqMergeIssue: begin
          seq_phase    <= PhRunning;
          seq_phase_we <= 1'b1;
          seq_q        <= SeqSettle;
        end

        SeqIssue: begin
          seq_phase    <= PhRunning;
          seq_phase_we <= 1'b1;
          seq_q        <= SeqSettle;
        end

        // Next pass, or the end of the job
        SeqPassDone: begin
          seq_phase_we <= 1'b1;
          seq_q        <= SeqWrite;
          job_end_q    <= 1'b1;
          if (killed_i[sel_q]) begin
            seq_phase <= PhDrain;
          end else if (stage_job.op == PktJoin && pass_i[sel_q] != PassCheck) begin
            seq_phase_we <= 1'b0;
            job_end_q    <= 1'b0;
            join_event_q <= JoinPassDone;
            seq_q        <= SeqJoinStart;
          end else begin
            unique case (pass_i[sel_q])
              PassCheck: begin
                seq_pass    <= first_pass(stage_job.op);
                seq_pass_we <= 1'b1;
                seq_phase   <= PhReady;
                if (stage_job.op == PktJoin) begin
                  seq_phase_we <= 1'b0;
                  seq_pass_we  <= 1'b0;
                  job_end_q    <= 1'b0;
                  join_event_q <= JoinBegin;
                  seq_q        <= SeqJoinStart;
                end
              end

              // The region is checked against the histogram before any output write
              PassHistogram: begin
                ctx_q.required_bytes <= part_required_i;
                if (part_required_i > ctx_q.output_size) begin
                  ctx_q.rows_written  <= '0;
                  ctx_q.bytes_written <= '0;
                  seq_phase           <= PhSuspend;
                end else begin
                  seq_pass    <= PassScatter;
                  seq_pass_we <= 1'b1;
                  seq_phase   <= PhReady;
                  job_end_q   <= 1'b0;
                end
              end

              PassScatter: begin
                ctx_q.rows_written   <= part_records_i;
                ctx_q.bytes_written  <= ctx_q.required_bytes;
                ctx_q.required_bytes <= '0;
                seq_phase            <= PhComplete;
              end

              default: begin
                if (out_pass_i[sel_q] && merge_refused) begin
                  ctx_q.rows_written  <= '0;
                  ctx_q.bytes_written <= '0;
                  seq_status          <= StatusInvalidDescriptor;
                  seq_status_we       <= 1'b1;
                  seq_phase           <= PhComplete;
                end else if (out_pass_i[sel_q]) begin
                  ctx_q.rows_written  <= stream_status_i[tree_sel_q].rows;
                  ctx_q.bytes_written <= stream_status_i[tree_sel_q].bytes;
                  ctx_q.cursor        <= ctx_q.rows;
                  if (stream_status_i[tree_sel_q].full) begin
                    ctx_q.skip <= ctx_q.skip + stream_status_i[tree_sel_q].rows;
                    seq_phase  <= PhSuspend;
                  end else begin
                    seq_phase <= PhComplete;
                  end
                end else begin
                  ctx_q.level <= merge_next_i[sel_q] ? ctx_q.level + RunLevelWidth'(1) : '0;
                  seq_phase   <= PhReady;

                  // Filtered runs hold only the surviving rows, so they are counted again
                  if (!merge_next_i[sel_q] && stage_job.num_predicates != '0) begin
                    ctx_q.rows   <= stream_status_i[RunGenTree].rows;
                    seq_phase_we <= 1'b0;
                    recount_q    <= 1'b1;
                    plan_start   <= 1'b1;
                    seq_q        <= SeqRecount;
                  end
                end
              end
            endcase
          end
        end

        // Runs left after the filter, and none means nothing to merge
        SeqRecount: begin
          if (plan_done_i) begin
            recount_q    <= 1'b0;
            ctx_q.runs   <= plan_i.runs;
            seq_phase    <= (ctx_q.rows == '0) ? PhComplete : PhReady;
            seq_phase_we <= 1'b1;
            seq_q        <= SeqWrite;
          end
        end

        // Continuation beats, only when an address was given
        SeqSuspend: begin
          if (killed_i[sel_q]) begin
            seq_phase    <= PhDrain;
            seq_phase_we <= 1'b1;
            seq_q        <= SeqSettle;
          end else if (ctx_q.continuation_addr == '0) begin
            seq_status    <= StatusSuspended;
            seq_status_we <= 1'b1;
            seq_phase     <= PhComplete;
            seq_phase_we  <= 1'b1;
            seq_q         <= SeqSettle;
          end else if (cont_push_o) begin
            beat_q <= beat_q + 3'd1;
            if (beat_q == 3'(ContWrites - 1)) begin
              ctx_q.cont_written <= 1'b1;
              seq_phase          <= PhSuspendWait;
              seq_phase_we       <= 1'b1;
              seq_q              <= SeqWrite;
            end
          end
        end

        SeqComplete: begin
          seq_phase    <= PhCmplWait;
          seq_phase_we <= 1'b1;
          seq_q        <= SeqSettle;
        end

        SeqRetire: begin
          seq_phase    <= PhRetireWait;
          seq_phase_we <= 1'b1;
          seq_q        <= SeqSettle;
        end

        SeqWrite: seq_q <= SeqSettle;

        SeqJoinStart: seq_q <= SeqJoinWait;

        SeqJoinWait: begin
          if (join_done_i) begin
            ctx_q         <= join_step_i.ctx;
            seq_pass      <= join_step_i.pass;
            seq_pass_we   <= join_step_i.pass_we;
            seq_status    <= join_step_i.status;
            seq_status_we <= (join_step_i.status != StatusOk);
            seq_phase     <= join_step_i.phase;
            seq_phase_we  <= 1'b1;
            job_end_q     <= join_step_i.job_end;
            seq_q         <= SeqWrite;
          end
        end

        // Header entry of the next partition
        SeqHead: begin
          if (killed_i[sel_q]) begin
            seq_phase    <= PhDrain;
            seq_phase_we <= 1'b1;
            seq_q        <= SeqWrite;
          end else if (fetch_cmd_ready_i) begin
            seq_phase    <= PhFetch;
            seq_phase_we <= 1'b1;
            seq_q        <= SeqWrite;
          end
        end

        // Phase writes land a cycle after the routine and the service
        // requests are registered, so two cycles pass before the next pick
        SeqSettle: begin
          settle_q <= !settle_q;
          if (settle_q) seq_q <= SeqIdle;
        end

        default: seq_q <= SeqIdle;
      endcase
    end
  end

  assign rec_dest_o        = rec_dest_q;
  assign rec_raw_o         = rec_raw_q;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign phase_we_o        = seq_phase_we;
  assign phase_o           = seq_phase;
  assign status_we_o       = seq_status_we;
  assign status_o          = seq_status;
  assign pass_we_o         = seq_pass_we;
  assign pass_o            = seq_pass;
  assign cont_checked_o    = cont_loaded_q;
  assign cont_accept_o     = (seq_q == SeqCont) && fetch_cmd_valid && fetch_cmd_ready_i;
  assign cont_merge_o      = (job_beat_i[95:64] == ContPassMerge);
  assign plan_write_o      = (seq_q == SeqPlan) && plan_done_i;
  assign pass_release_o    = (seq_q == SeqPassDone);
  assign complete_o        = (seq_q == SeqComplete);
  assign retire_issue_o    = (seq_q == SeqRetire);
  assign sel_o             = sel_q;
  assign tree_sel_o        = tree_sel_q;
  assign ctx_o             = ctx_q;
  assign single_run_o      = ctx_q.runs <= 64'd1;
  assign level_o           = ctx_rdata.level;
  assign job_end_o         = job_end_q;
  assign cont_beat_o       = beat_q;
  assign fetch_cmd_o       = fetch_cmd;
  assign fetch_cmd_valid_o = fetch_cmd_valid && (seq_q == SeqIdle || fetch_cmd_ready_i);
  assign plan_start_o      = plan_start;
  assign recount_o         = recount_q;
  assign merge_calc_o      = (seq_q == SeqMergeCalc);
  assign load_o            = (seq_q == SeqLoad);
  assign load_step_o       = load_q;
  assign load_cont_o       = (routine_q == PhContDone);
  assign join_start_o      = (seq_q == SeqJoinStart);
  assign join_event_o      = join_event_q;
  assign join_pass_o       = pass_i[sel_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The context write of a launch lands while the sequencer settles
  launch_settles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_take_o |=> seq_q == SeqSettle && !settle_q);

  // The accepted continuation is flagged for the job that loaded it
  continuation_flag_of_loaded_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cont_loaded |=> seq_q == SeqWrite && $stable(
      sel_q
  ));

  load_of_picked_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_re |-> $onehot(
      pick_i
  ) && (pick_i & service_i) != '0);
`endif

endmodule
