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
    input  logic                            rst_ni,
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
    // merge0 and merge1
    output merge_cmd_t     [           1:0] merge_cmd_o,
    output logic           [           1:0] merge_cmd_valid_o,
    input  logic           [           1:0] merge_cmd_ready_i,
    output merge_leaf_t    [           1:0] merge_leaf_o,
    output logic           [           1:0] merge_leaf_valid_o,
    input  logic           [           1:0] merge_leaf_ready_i,
    input  engine_done_t   [           1:0] merge_done_i,
    input  logic           [           1:0] merge_done_valid_i,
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
    input  job_mask_t                       wr_busy_i
);

  localparam int unsigned ContWrites = DescBeats;
  localparam int unsigned DescAddrWidth = $clog2(MaxJobs * DescBeats);


  typedef enum logic [3:0] {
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
    SeqSettle
  } seq_e;

  // ===========================================================================
  // Job table
  // ===========================================================================

  phase_e    [      MaxJobs-1:0] phase;
  pkt_type_e [      MaxJobs-1:0] kind;
  status_e   [      MaxJobs-1:0] status;
  job_mask_t                     resume;
  job_mask_t                     cont_ok;
  job_mask_t                     killed;
  job_mask_t                     merge_next;
  pass_e     [      MaxJobs-1:0] pass;
  job_mask_t                     out_pass;
  job_mask_t                     wide;
  job_mask_t                     tree;
  job_mask_t                     running;
  job_mask_t                     service;
  job_mask_t                     pick;
  job_mask_t                     free_onehot;
  addr_t     [      MaxJobs-1:0] err_addr;
  err_src_e  [      MaxJobs-1:0] err_src;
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

  seq_e                             seq_q;
  logic                             settle_q;
  job_id_t                          sel_q;
  phase_e                           routine_q;
  logic         [              2:0] load_q;
  job_ctx_t                         ctx_q;
  beat_t                            stage_q            [7];
  logic                             tree_sel_q;
  logic         [              7:0] level_shift_q;
  logic         [             63:0] level_runs_q;
  logic         [              2:0] beat_q;
  logic                             job_end_q;
  logic                             recount_q;
  logic         [             63:0] part_records_q;
  logic         [             63:0] part_required_q;
  rec_dest_e                        rec_dest_q;
  logic         [             63:0] plan_rows;
  logic         [             63:0] join_rows;

  logic                             ctx_re;
  logic                             ctx_we;
  job_ctx_t                         ctx_rdata;
  logic                             desc_re;
  logic         [DescAddrWidth-1:0] desc_raddr;
  beat_t                            desc_rdata;

  fetch_cmd_t                       fetch_cmd;
  logic                             fetch_cmd_valid;
  logic                             fetch_cmd_ready;
  fetch_done_t                      fetch_done;
  logic                             fetch_done_valid;
  rd_ctrl_req_t                     fetch_rd_req;
  logic                             fetch_rd_req_valid;
  logic                             fetch_rd_req_ready;
  rd_ctrl_rsp_t                     fetch_rd_rsp;
  logic                             fetch_rd_rsp_valid;
  logic                             fetch_rd_rsp_ready;
  addr_t                            filt_addr;

  plan_t                            plan;
  logic                             plan_start;
  logic                             plan_done;

  logic                             launch_take;
  logic                             cont_good;
  logic                             launch_bad;
  logic                             launch_fetch;
  job_id_t                          launch_job;
  job_ctx_t                         launch_ctx;

  // Phase and flag writes from the sequencer
  logic                             seq_phase_we;
  phase_e                           seq_phase;
  logic                             seq_status_we;
  status_e                          seq_status;
  logic                             seq_pass_we;
  pass_e                            seq_pass;

  leaf_plan_t                       leaves_plan;
  logic                             rungen_issue;
  logic                             merge_issue;
  logic                             check_issue;
  logic                             part_issue;
  logic                             build_issue;
  logic                             probe_issue;
  logic                             unmatched_issue;
  logic                             cont_push;
  logic                             cont_response;
  logic         [             31:0] cont_kind;
  // Only the op, join type and filter count of the job beat are read here
  /* verilator lint_off UNUSEDSIGNAL */
  desc_job_t                        stage_job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign stage_job = job_of(stage_q[0]);
  assign rungen_issue = (seq_q == SeqRunGen);
  assign merge_issue = (seq_q == SeqMergeIssue);
  assign check_issue = (seq_q == SeqIssue) && (pass[sel_q] == PassCheck);
  assign part_issue = (seq_q == SeqIssue) && (pass[sel_q] inside {PassHistogram, PassScatter});
  assign build_issue = (seq_q == SeqIssue) && (pass[sel_q] == PassBuild);
  assign probe_issue = (seq_q == SeqIssue) && (pass[sel_q] == PassProbe);
  assign unmatched_issue = (seq_q == SeqIssue) && (pass[sel_q] == PassUnmatched);

  always_comb begin
    unique case (pass[sel_q])
      PassHistogram: cont_kind = ContPassPartition;
      PassProbe:     cont_kind = ContPassProbe;
      PassUnmatched: cont_kind = ContPassUnmatched;
      default:       cont_kind = merge_next[sel_q] ? ContPassMerge : ContPassRunGen;
    endcase
  end

  // The join stream counts are registered to keep the port off the two adds
  // below. They have settled long before the job's pass end is served.
  logic [63:0] join_count_q;
  logic [63:0] join_bytes_q;
  logic        join_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_count_q <= '0;
      join_bytes_q <= '0;
      join_full_q  <= 1'b0;
    end else begin
      join_count_q <= stream_status_i[StreamJoin].rows;
      join_bytes_q <= stream_status_i[StreamJoin].bytes;
      join_full_q  <= stream_status_i[StreamJoin].full;
    end
  end

  assign join_rows = ctx_q.rows_written + join_count_q;

  // The merge level of a resumed SORT counts the records its runs hold
  assign plan_rows = recount_q ? ctx_q.rows :
      (resume[sel_q] && merge_next[sel_q]) ? ctx_q.cursor : table_of(
      stage_q[1]
  ).row_count;

  function automatic pass_e first_pass(pkt_type_e op);
    unique case (op)
      PktPartition: return PassHistogram;
      PktJoin:      return PassBuild;
      default:      return PassSort;
    endcase
  endfunction
  assign cont_push     = (seq_q == SeqSuspend) && !killed[sel_q] &&
      (ctx_q.continuation_addr != '0) && (!wr_mbox || wr_req_ready_i);
  assign cont_response = wr_rsp_valid_i && ready;

  assign launch_job = encode_job(free_onehot);
  assign launch_bad   = (launch_i.packet.descriptor_addr[5:0] != '0) ||
      (launch_i.packet.continuation_addr[5:0] != '0) ||
      (launch_i.packet.output_base[5:0] != '0) ||
      !(launch_i.header.kind inside {PktSort, PktPartition, PktJoin, PktResume}) ||
      ((launch_i.header.kind == PktResume) && (launch_i.packet.continuation_addr == '0));
  assign launch_fetch = !launch_bad;

  assign launch_ready_o = ready && (seq_q == SeqIdle) && (service == '0) &&
      (|free_onehot) && fetch_cmd_ready;
  assign launch_take = launch_valid_i && launch_ready_o;

  always_comb begin
    launch_ctx                   = '0;
    launch_ctx.descriptor_addr   = launch_i.packet.descriptor_addr;
    launch_ctx.output_base       = launch_i.packet.output_base;
    launch_ctx.output_size       = launch_i.packet.output_size;
    launch_ctx.continuation_addr = launch_i.packet.continuation_addr;
    launch_ctx.completion_addr   = launch_i.packet.completion_addr;
    launch_ctx.queue_id          = launch_i.queue_id;
    launch_ctx.origin_queue      = launch_i.queue_id;
    launch_ctx.packet_index      = launch_i.packet_index;
    launch_ctx.pasid             = launch_i.pasid;
  end

  // Fetch requests: a descriptor or continuation at launch, the descriptor
  // of a RESUME after its continuation was checked
  always_comb begin
    fetch_cmd       = '0;
    fetch_cmd_valid = 1'b0;
    if (seq_q == SeqIdle) begin
      fetch_cmd.job = launch_job;
      fetch_cmd.cont = (launch_i.header.kind == PktResume);
      fetch_cmd.addr  = fetch_cmd.cont ? launch_i.packet.continuation_addr :
          launch_i.packet.descriptor_addr;
      fetch_cmd.pasid = launch_i.pasid;
      fetch_cmd_valid = launch_take && launch_fetch;
    end else if (seq_q == SeqCont) begin
      fetch_cmd.job   = sel_q;
      fetch_cmd.cont  = 1'b0;
      fetch_cmd.addr  = ctx_q.descriptor_addr;
      fetch_cmd.pasid = ctx_q.pasid;
      fetch_cmd_valid = !killed[sel_q] && cont_good;
    end
  end

  // Continuation check: the fields for software, then the private ones
  assign cont_good = (stage_q[0][31:0] == ContMagic) && (stage_q[0][63:32] < 32'(MaxQueues)) &&
      (stage_q[0][95:64] <= ContPassPartition) && (stage_q[0][127:96] < 32'd32);

  // Context and descriptor reads

  always_comb begin
    ctx_re     = (seq_q == SeqIdle) && (service != '0);
    desc_re    = (seq_q == SeqLoad) && (load_q < 3'd7);
    desc_raddr = {sel_q, (routine_q == PhContDone) ? ContBeat : load_q};
  end

  // Merge pass geometry
  logic  [15:0] merge_sets;
  logic  [ 5:0] merge_ways;
  addr_t        merge_in_base;
  addr_t        merge_out_base;
  logic         merge_to_output;

  always_comb begin
    merge_ways = (level_runs_q > 64'd32) ? 6'd32 : level_runs_q[5:0];
    merge_to_output = (level_runs_q <= 64'd32);
    merge_sets = 16'((level_runs_q + 64'd31) >> 5);
    merge_in_base = ctx_q.level[0] ? ctx_q.scratch_base + ctx_q.area_bytes : ctx_q.scratch_base;
    merge_out_base = ctx_q.level[0] ? ctx_q.scratch_base : ctx_q.scratch_base + ctx_q.area_bytes;

    leaves_plan = '0;
    leaves_plan.job = sel_q;
    leaves_plan.base = merge_in_base;
    leaves_plan.run_bytes   = (64'(ctx_q.blocks) * 64'(ctx_q.shape.slot_bytes)) <<
        (level_shift_q + 8'd10);
    leaves_plan.run_records = (64'(ctx_q.blocks) << 10) << level_shift_q;
    leaves_plan.rows = ctx_q.rows;
    leaves_plan.ways = merge_ways;
    leaves_plan.sets = merge_sets;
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
    end else begin
      seq_phase_we  <= 1'b0;
      seq_status_we <= 1'b0;
      seq_pass_we   <= 1'b0;
      plan_start    <= 1'b0;
      job_end_q     <= 1'b0;
      if (rungen_issue) rec_dest_q <= RecToBsort;
      if (part_issue) rec_dest_q <= RecToPart;
      if (build_issue || probe_issue) rec_dest_q <= RecToHjoin;
      unique case (seq_q)
        SeqIdle: begin
          if (service != '0) begin
            sel_q      <= encode_job(pick);
            tree_sel_q <= tree[encode_job(pick)];
            routine_q  <= phase[encode_job(pick)];
            load_q     <= '0;
            seq_q      <= SeqLoad;
          end else if (launch_take) begin
            seq_q <= SeqSettle;
          end
        end

        // Context, then descriptor beats 0 to 3 (or the continuation beat)
        SeqLoad: begin
          load_q <= load_q + 3'd1;
          if (load_q == 3'd0) ctx_q <= ctx_rdata;
          if (load_q == 3'd1 && routine_q == PhContDone) begin
            seq_q <= SeqCont;
          end else if (load_q == 3'd7 ||
                       !(routine_q inside {PhContDone, PhDescDone, PhPassDone}) &&
                       !(routine_q == PhReady && !(pass[sel_q] == PassSort && merge_next[sel_q])))
          begin
            seq_q <= SeqSettle;
            unique case (routine_q)
              PhDescDone: begin
                if (killed[sel_q]) begin
                  seq_phase    <= PhComplete;
                  seq_phase_we <= 1'b1;
                end else begin
                  plan_start <= 1'b1;
                  seq_q      <= SeqPlan;
                end
              end
              PhReady: begin
                if (killed[sel_q]) begin
                  seq_phase    <= PhDrain;
                  seq_phase_we <= 1'b1;
                  job_end_q    <= 1'b1;
                end else if (pass[sel_q] != PassSort) begin
                  seq_q <= SeqIssue;
                end else if (merge_next[sel_q]) begin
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
              PhRetire:   seq_q <= SeqRetire;
              default:    seq_q <= SeqSettle;
            endcase
          end
        end

        // RESUME: check the continuation, then fetch the descriptor
        SeqCont: begin
          if (killed[sel_q]) begin
            seq_phase    <= PhComplete;
            seq_phase_we <= 1'b1;
            seq_q        <= SeqSettle;
          end else if (!fetch_cmd_valid) begin
            seq_status    <= StatusInvalidDescriptor;
            seq_status_we <= 1'b1;
            seq_phase     <= PhComplete;
            seq_phase_we  <= 1'b1;
            seq_q         <= SeqSettle;
          end else if (fetch_cmd_ready) begin
            ctx_q.origin_queue <= queue_id_t'(stage_q[0][63:32]);
            ctx_q.level        <= RunLevelWidth'(stage_q[0][127:96]);
            ctx_q.skip         <= stage_q[0][191:128];
            ctx_q.cursor       <= stage_q[0][255:192];
            ctx_q.probe_muted  <= (stage_q[0][95:64] == ContPassUnmatched);
            ctx_q.cont_pass    <= stage_q[0][66:64];
            seq_phase          <= PhFetch;
            seq_phase_we       <= 1'b1;
            seq_q              <= SeqWrite;
          end
        end

        SeqPlan: begin
          if (plan_done) begin
            seq_phase_we       <= 1'b1;
            seq_q              <= SeqWrite;
            ctx_q.scratch_base <= job_of(stage_q[0]).scratch_base;
            if (plan.status != StatusOk) begin
              seq_status    <= plan.status;
              seq_status_we <= 1'b1;
              seq_phase     <= PhComplete;
            end else begin
              seq_phase        <= PhReady;
              seq_pass         <= plan.filtered ? PassCheck : first_pass(plan.op);
              seq_pass_we      <= 1'b1;
              ctx_q.rows       <= plan_rows;
              ctx_q.seg_class  <= plan.seg_class;
              ctx_q.shape      <= plan.shape;
              ctx_q.out_bytes  <= plan.out_bytes;
              ctx_q.blocks     <= plan.blocks;
              ctx_q.runs       <= plan.runs;
              ctx_q.area_bytes <= plan.area_bytes;
              if (!resume[sel_q]) begin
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
          tree_sel_q <= !tree_free[0];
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
          if (killed[sel_q]) begin
            seq_phase <= PhDrain;
          end else begin
            unique case (pass[sel_q])
              PassCheck: begin
                seq_pass    <= first_pass(stage_job.op);
                seq_pass_we <= 1'b1;
                seq_phase   <= PhReady;
              end

              // The region is checked against the histogram before any output write
              PassHistogram: begin
                ctx_q.required_bytes <= part_required_q;
                if (part_required_q > ctx_q.output_size) begin
                  ctx_q.rows_written  <= '0;
                  ctx_q.bytes_written <= '0;
                  seq_phase           <= PhSuspend;
                end else begin
                  seq_pass    <= PassScatter;
                  seq_pass_we <= 1'b1;
                  seq_phase   <= PhReady;
                end
              end

              PassScatter: begin
                ctx_q.rows_written   <= part_records_q;
                ctx_q.bytes_written  <= ctx_q.required_bytes;
                ctx_q.required_bytes <= '0;
                seq_phase            <= PhComplete;
              end

              PassBuild: begin
                seq_pass    <= PassProbe;
                seq_pass_we <= 1'b1;
                seq_phase   <= PhReady;
                job_end_q   <= 1'b0;
              end

              PassProbe, PassUnmatched: begin
                ctx_q.rows_written  <= join_rows;
                ctx_q.bytes_written <= ctx_q.bytes_written + join_bytes_q;
                if (join_full_q) begin
                  ctx_q.skip <= ctx_q.skip + join_rows;
                  if (pass[sel_q] == PassUnmatched) begin
                    ctx_q.cursor <= ctx_q.cursor + join_count_q;
                  end
                  seq_phase <= PhSuspend;
                end else if (pass[sel_q] == PassProbe && stage_job.join_type == JoinRight) begin
                  seq_pass    <= PassUnmatched;
                  seq_pass_we <= 1'b1;
                  seq_phase   <= PhReady;
                  job_end_q   <= 1'b0;
                end else begin
                  seq_phase <= PhComplete;
                end
              end

              default: begin
                if (out_pass[sel_q]) begin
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
                  ctx_q.level <= merge_next[sel_q] ? ctx_q.level + RunLevelWidth'(1) : '0;
                  seq_phase   <= PhReady;

                  // Filtered runs hold only the surviving rows, so they are counted again
                  if (!merge_next[sel_q] && stage_job.num_predicates != '0) begin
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
          if (plan_done) begin
            recount_q    <= 1'b0;
            ctx_q.runs   <= plan.runs;
            seq_phase    <= (ctx_q.rows == '0) ? PhComplete : PhReady;
            seq_phase_we <= 1'b1;
            seq_q        <= SeqWrite;
          end
        end

        // Continuation beats, only when an address was given
        SeqSuspend: begin
          if (killed[sel_q]) begin
            seq_phase    <= PhDrain;
            seq_phase_we <= 1'b1;
            seq_q        <= SeqSettle;
          end else if (ctx_q.continuation_addr == '0) begin
            seq_status    <= StatusSuspended;
            seq_status_we <= 1'b1;
            seq_phase     <= PhComplete;
            seq_phase_we  <= 1'b1;
            seq_q         <= SeqSettle;
          end else if (cont_push) begin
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

  function automatic desc_table_t table_of(beat_t beat);
    return desc_table_t'(beat[$bits(desc_table_t)-1:0]);
  endfunction

  function automatic desc_job_t job_of(beat_t beat);
    return desc_job_t'(beat[$bits(desc_job_t)-1:0]);
  endfunction

  // Partition counts of the last histogram or scatter pass, read at its end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_records_q  <= '0;
      part_required_q <= '0;
    end else if (part_done_valid_i) begin
      part_records_q  <= part_done_i.records;
      part_required_q <= part_done_i.required_bytes;
    end
  end

  assign rec_dest_o = rec_dest_q;

  // Descriptor beats arrive one cycle after their read
  always_ff @(posedge clk_i) begin
    if (seq_q == SeqLoad && load_q != 3'd0) begin
      stage_q[(routine_q==PhContDone)?3'd0 : load_q-3'd1] <= desc_rdata;
    end
  end

  // Merge level: runs at level L are ceil(runs / 32^L), 32^L times longer
  always_ff @(posedge clk_i) begin
    if (seq_q == SeqLoad) begin
      level_shift_q <= 8'(ctx_rdata.level) * 8'd5;
    end
    if (seq_q == SeqMergeCalc) begin
      level_runs_q <= (ctx_q.runs + ((64'd1 << level_shift_q) - 64'd1)) >> level_shift_q;
    end
  end

  assign ctx_we = (seq_q == SeqWrite) || launch_take;

  opw_ram_1r1w #(
      .Depth(MaxJobs),
      .Width($bits(job_ctx_t))
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .we_i   (ctx_we),
      .waddr_i(launch_take ? launch_job : sel_q),
      .wdata_i(launch_take ? launch_ctx : ctx_q),
      .re_i   (ctx_re),
      .raddr_i(encode_job(pick)),
      .rdata_o(ctx_rdata)
  );

  // ===========================================================================
  // Submodules
  // ===========================================================================

  opw_sched_table #(
      .Cfg(Cfg)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_o           (ready),
      .launch_take_i     (launch_take),
      .launch_job_i      (launch_job),
      .launch_bad_i      (launch_bad),
      .launch_kind_i     (launch_i.header.kind),
      .launch_queue_i    (launch_i.queue_id),
      .sel_i             (sel_q),
      .seq_phase_we_i    (seq_phase_we),
      .seq_phase_i       (seq_phase),
      .seq_status_we_i   (seq_status_we),
      .seq_status_i      (seq_status),
      .cont_checked_i    (seq_q == SeqCont && cont_good),
      .cont_accept_i     (seq_q == SeqCont && fetch_cmd_valid && fetch_cmd_ready),
      .cont_merge_i      (stage_q[0][95:64] == ContPassMerge),
      .plan_write_i      (seq_q == SeqPlan && plan_done),
      .plan_wide_i       (plan.wide_rungen),
      .plan_class_i      (plan.seg_class),
      .pass_write_i      (seq_pass_we),
      .pass_i            (seq_pass),
      .rungen_issue_i    (rungen_issue),
      .rungen_output_i   (ctx_q.runs <= 64'd1),
      .merge_issue_i     (merge_issue),
      .merge_output_i    (merge_to_output),
      .tree_i            (tree_sel_q),
      .pass_release_i    (seq_q == SeqPassDone),
      .cont_push_i       (cont_push),
      .record_build_i    (seq_q == SeqComplete),
      .front_free_i      (front_free),
      .tree_free_i       (tree_free),
      .pool_fit_i        (pool_fit),
      .narrow_fit_i      (narrow_fit),
      .wide_fit_i        (wide_fit),
      .class_fit_i       (class_fit),
      .hjoin_free_i      (hjoin_free),
      .join_stream_free_i(join_stream_free),
      .pass_complete_i   (pass_complete),
      .wr_mbox_i         (wr_mbox),
      .cmpl_mbox_i       (cmpl_mbox),
      .retire_mbox_i     (retire_mbox),
      .wr_busy_i         (wr_busy_i),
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
      .cont_response_i   (cont_response),
      .wr_rsp_i          (wr_rsp_i),
      .cmpl_rsp_i        (cmpl_rsp_i),
      .cmpl_rsp_valid_i  (cmpl_rsp_valid_i),
      .retire_take_i     (retire_valid_o && retire_ready_i),
      .retire_job_i      (retire_o.job),
      .phase_o           (phase),
      .kind_o            (kind),
      .status_o          (status),
      .resume_o          (resume),
      .cont_ok_o         (cont_ok),
      .killed_o          (killed),
      .merge_next_o      (merge_next),
      .pass_o            (pass),
      .out_pass_o        (out_pass),
      .wide_o            (wide),
      .tree_o            (tree),
      .running_o         (running),
      .service_o         (service),
      .pick_o            (pick),
      .free_o            (free_onehot),
      .err_addr_o        (err_addr),
      .err_src_o         (err_src),
      .job_kill_o        (job_kill_o)
  );

  opw_sched_fetch u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_i         (fetch_cmd),
      .cmd_valid_i   (fetch_cmd_valid && (seq_q == SeqIdle || fetch_cmd_ready)),
      .cmd_ready_o   (fetch_cmd_ready),
      .done_o        (fetch_done),
      .done_valid_o  (fetch_done_valid),
      .desc_re_i     (desc_re),
      .desc_raddr_i  (desc_raddr),
      .desc_rdata_o  (desc_rdata),
      .rd_req_o      (fetch_rd_req),
      .rd_req_valid_o(fetch_rd_req_valid),
      .rd_req_ready_i(fetch_rd_req_ready),
      .rd_rsp_i      (fetch_rd_rsp),
      .rd_rsp_valid_i(fetch_rd_rsp_valid),
      .rd_rsp_ready_o(fetch_rd_rsp_ready)
  );

  opw_sched_rdmux u_rdmux (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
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
      .rst_ni            (rst_ni),
      .sel_i             (sel_q),
      .tree_i            (tree_sel_q),
      .wide_i            (wide[sel_q]),
      .rungen_issue_i    (rungen_issue),
      .merge_issue_i     (merge_issue),
      .check_issue_i     (check_issue),
      .part_issue_i      (part_issue),
      .build_issue_i     (build_issue),
      .probe_issue_i     (probe_issue),
      .unmatched_issue_i (unmatched_issue),
      .class_i           (ctx_q.seg_class),
      .release_i         (seq_q == SeqPassDone),
      .job_end_i         (job_end_q),
      .leaf_plan_i       (leaves_plan),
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
      .merge_leaf_ready_i(merge_leaf_ready_i)
  );

  opw_sched_cmd u_cmd (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sel_i(sel_q),
      .tree_i(tree_sel_q),
      .ctx_i(ctx_q),
      .stage_i({
        stage_q[6], stage_q[5], stage_q[4], stage_q[3], stage_q[2], stage_q[1], stage_q[0]
      }),
      .rungen_issue_i(rungen_issue),
      .merge_issue_i(merge_issue),
      .check_issue_i(check_issue),
      .part_issue_i(part_issue),
      .scatter_i(pass[sel_q] == PassScatter),
      .build_issue_i(build_issue),
      .probe_issue_i(probe_issue),
      .unmatched_issue_i(unmatched_issue),
      .class_line_i(class_line),
      .hjoin_line_i(hjoin_line),
      .cont_push_i(cont_push),
      .complete_i(seq_q == SeqComplete),
      .retire_i(seq_q == SeqRetire),
      .rungen_line_i(rungen_line),
      .pool_line_i(pool_line),
      .merge_ways_i(merge_ways),
      .merge_sets_i(merge_sets),
      .merge_to_output_i(merge_to_output),
      .merge_out_base_i(merge_out_base),
      .cont_beat_i(beat_q),
      .cont_kind_i(cont_kind),
      .status_i(status[sel_q]),
      .err_addr_i(err_addr[sel_q]),
      .err_src_i(err_src[sel_q]),
      .resume_i(resume[sel_q] && cont_ok[sel_q]),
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
      .retire_ready_i(retire_ready_i)
  );

  opw_sched_plan #(
      .Cfg(Cfg)
  ) u_plan (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(plan_start),
      .recount_i(recount_q),
      .rows_i(plan_rows),
      .kind_i(kind[sel_q]),
      .resume_i(resume[sel_q]),
      .cont_pass_i(32'(ctx_q.cont_pass)),
      .cont_level_i(ctx_q.level),
      .job_i(job_of(stage_q[0])),
      .table_i(table_of(stage_q[1])),
      .cols_i({
        desc_cols_t'(stage_q[3][$bits(desc_cols_t)-1:0]),
        desc_cols_t'(stage_q[2][$bits(desc_cols_t)-1:0])
      }),
      .probe_table_i(table_of(stage_q[4])),
      .probe_cols_i({
        desc_cols_t'(stage_q[6][$bits(desc_cols_t)-1:0]),
        desc_cols_t'(stage_q[5][$bits(desc_cols_t)-1:0])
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmpl_req_valid_o |-> !job_kill_o[cmpl_req_o.job]);



  retire_of_finishing_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_valid_o |-> phase[retire_o.job] inside {PhRetire, PhRetireWait});
`endif

endmodule
