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
    // job errors, whose address is logged by the reporting unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_err_t                        rd_err_i,
    input  logic                            rd_err_valid_i,
    output logic                            rd_err_ready_o,
    input  job_err_t                        wr_err_i,
    input  logic                            wr_err_valid_i,
    output logic                            wr_err_ready_o,
    input  job_err_t                        spm_err_i,
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int unsigned NumJobs = (Cfg.NumJobs < MaxJobs) ? Cfg.NumJobs : MaxJobs;
  localparam int unsigned ContWrites = DescBeats;
  localparam int unsigned DescAddrWidth = $clog2(MaxJobs * DescBeats);

  typedef enum logic [3:0] {
    PhFree,
    PhFetch,
    PhContDone,
    PhDescDone,
    PhReady,
    PhRunning,
    PhPassDone,
    PhSuspend,
    PhSuspendWait,
    PhDrain,
    PhComplete,
    PhCmplWait,
    PhRetire,
    PhRetireWait
  } phase_e;

  typedef enum logic [3:0] {
    SeqIdle,
    SeqLoad,
    SeqCont,
    SeqPlan,
    SeqRunGen,
    SeqMergeCalc,
    SeqMergeIssue,
    SeqPassDone,
    SeqSuspend,
    SeqComplete,
    SeqRetire,
    SeqWrite,
    SeqSettle
  } seq_e;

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
  logic [MaxJobs-1:0] merge_next_q;  // next or current pass is a merge
  logic [MaxJobs-1:0] out_pass_q;  // current pass writes the output region
  logic [MaxJobs-1:0] wide_q;
  logic [MaxJobs-1:0] cont_error_q;
  logic [3:0] cont_count_q[MaxJobs];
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

  assign abort_ready_o   = ready_q;
  assign rd_err_ready_o  = ready_q;
  assign wr_err_ready_o  = ready_q;
  assign spm_err_ready_o = ready_q;
  assign wr_rsp_ready_o  = ready_q;

  // ===========================================================================
  // Service requests
  // ===========================================================================

  logic                     front_mbox;
  logic      [NumTrees-1:0] merge_mbox;
  logic                     wr_mbox;
  logic                     cmpl_mbox;
  logic                     retire_mbox;
  logic                     front_free;
  logic      [NumTrees-1:0] tree_free;
  logic                     pool_fit;
  logic                     narrow_fit;
  logic                     wide_fit;
  spm_line_t                rungen_line;
  spm_line_t                pool_line;
  logic      [ MaxJobs-1:0] pass_complete;
  logic      [ MaxJobs-1:0] wants_rungen;
  logic      [ MaxJobs-1:0] service;
  logic      [ MaxJobs-1:0] service_q;
  logic      [ MaxJobs-1:0] tree_q;

  always_comb begin
    for (int j = 0; j < MaxJobs; j++) begin
      wants_rungen[j] = (phase_q[j] == PhReady) && !killed_q[j] && !merge_next_q[j];
    end

    // An older job waiting for run generation holds back every younger pass,
    // so that merge passes of later jobs cannot starve it
    for (int j = 0; j < MaxJobs; j++) begin
      logic blocked;
      logic startable;
      blocked = |(wants_rungen & older_q_column(job_id_t'(j)));
      if (merge_next_q[j]) begin
        startable = (|tree_free) && pool_fit && !wr_busy_i[j];
      end else begin
        startable = front_free && (&tree_free) && (wide_q[j] ? wide_fit : narrow_fit);
      end
      unique case (phase_q[j])
        PhContDone, PhDescDone, PhPassDone: service[j] = 1'b1;
        PhReady:    service[j] = killed_q[j] || (startable && !blocked);
        PhSuspend:  service[j] = !wr_mbox;
        PhComplete: service[j] = !cmpl_mbox;
        PhRetire:   service[j] = !retire_mbox;
        default:    service[j] = 1'b0;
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

  function automatic job_id_t encode(logic [MaxJobs-1:0] onehot);
    job_id_t index;
    index = '0;
    for (int j = 0; j < MaxJobs; j++) begin
      if (onehot[j]) index = job_id_t'(j);
    end
    return index;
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
  // Sequencer
  // ===========================================================================

  seq_e                            seq_q;
  logic                            settle_q;
  job_id_t                         sel_q;
  phase_e                          routine_q;
  logic        [              2:0] load_q;
  job_ctx_t                        ctx_q;
  beat_t                           stage_q          [4];
  logic                            tree_sel_q;
  logic        [              7:0] level_shift_q;
  logic        [             63:0] level_runs_q;
  logic        [              2:0] beat_q;

  logic                            ctx_re;
  logic                            ctx_we;
  job_ctx_t                        ctx_rdata;
  logic                            desc_re;
  logic        [DescAddrWidth-1:0] desc_raddr;
  beat_t                           desc_rdata;

  fetch_cmd_t                      fetch_cmd;
  logic                            fetch_cmd_valid;
  logic                            fetch_cmd_ready;
  fetch_done_t                     fetch_done;
  logic                            fetch_done_valid;

  plan_t                           plan;
  logic                            plan_start;
  logic                            plan_done;

  logic                            launch_take;
  logic                            cont_good;
  logic                            launch_bad;
  logic                            launch_fetch;
  job_id_t                         launch_job;
  job_ctx_t                        launch_ctx;

  // Phase and flag writes from the sequencer
  logic                            seq_phase_we;
  phase_e                          seq_phase;
  logic                            seq_status_we;
  status_e                         seq_status;

  leaf_plan_t                      leaves_plan;
  logic                            rungen_issue;
  logic                            merge_issue;
  logic                            cont_push;
  logic                            cont_response;

  assign rungen_issue = (seq_q == SeqRunGen);
  assign merge_issue = (seq_q == SeqMergeIssue);
  assign cont_push     = (seq_q == SeqSuspend) && !killed_q[sel_q] &&
      (ctx_q.continuation_addr != '0) && (!wr_mbox || wr_req_ready_i);
  assign cont_response = wr_rsp_valid_i && ready_q;

  assign launch_job = encode(free_onehot);
  assign launch_bad   = (launch_i.packet.descriptor_addr[5:0] != '0) ||
      (launch_i.packet.continuation_addr[5:0] != '0) ||
      (launch_i.packet.output_base[5:0] != '0) ||
      !(launch_i.header.kind inside {PktSort, PktPartition, PktJoin, PktResume}) ||
      ((launch_i.header.kind == PktResume) && (launch_i.packet.continuation_addr == '0));
  assign launch_fetch = !launch_bad;

  assign launch_ready_o = ready_q && (seq_q == SeqIdle) && (service_q == '0) &&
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
      fetch_cmd_valid = !killed_q[sel_q] && cont_good;
    end
  end

  // Continuation check: the fields for software, then the private ones
  assign cont_good = (stage_q[0][31:0] == ContMagic) && (stage_q[0][63:32] < 32'(MaxQueues)) &&
      (stage_q[0][95:64] <= ContPassMerge) && (stage_q[0][127:96] < 32'd32);

  // Context and descriptor reads
  logic [MaxJobs-1:0] pick;
  assign pick = oldest(service_q);

  always_comb begin
    ctx_re     = (seq_q == SeqIdle) && (service_q != '0);
    desc_re    = (seq_q == SeqLoad) && (load_q < 3'd4);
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
    end else begin
      seq_phase_we  <= 1'b0;
      seq_status_we <= 1'b0;
      plan_start    <= 1'b0;
      unique case (seq_q)
        SeqIdle: begin
          if (service_q != '0) begin
            sel_q      <= encode(pick);
            tree_sel_q <= tree_q[encode(pick)];
            routine_q  <= phase_q[encode(pick)];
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
          end else if (load_q == 3'd4 || routine_q != PhContDone &&
                       !(routine_q == PhDescDone || routine_q == PhReady && !merge_next_q[sel_q])) begin
            seq_q <= SeqSettle;
            unique case (routine_q)
              PhDescDone: begin
                if (killed_q[sel_q]) begin
                  seq_phase    <= PhComplete;
                  seq_phase_we <= 1'b1;
                end else begin
                  plan_start <= 1'b1;
                  seq_q      <= SeqPlan;
                end
              end
              PhReady: begin
                if (killed_q[sel_q]) begin
                  seq_phase    <= PhDrain;
                  seq_phase_we <= 1'b1;
                end else if (merge_next_q[sel_q]) begin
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
          if (killed_q[sel_q]) begin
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
            seq_phase          <= PhFetch;
            seq_phase_we       <= 1'b1;
            seq_q              <= SeqWrite;
          end
        end

        SeqPlan: begin
          if (plan_done) begin
            seq_phase_we <= 1'b1;
            seq_q        <= SeqWrite;
            if (plan.status != StatusOk || !plan.is_sort) begin
              seq_status    <= (plan.status != StatusOk) ? plan.status : StatusInvalidDescriptor;
              seq_status_we <= 1'b1;
              seq_phase     <= PhComplete;
            end else begin
              seq_phase          <= PhReady;
              ctx_q.rows         <= table_of(stage_q[1]).row_count;
              ctx_q.shape        <= plan.shape;
              ctx_q.out_bytes    <= plan.out_bytes;
              ctx_q.blocks       <= plan.blocks;
              ctx_q.runs         <= plan.runs;
              ctx_q.area_bytes   <= plan.area_bytes;
              ctx_q.scratch_base <= job_of(stage_q[0]).scratch_base;
              if (!resume_q[sel_q]) begin
                ctx_q.level <= '0;
                ctx_q.skip  <= '0;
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

        SeqPassDone: begin
          seq_phase_we <= 1'b1;
          seq_q        <= SeqWrite;
          if (killed_q[sel_q]) begin
            seq_phase <= PhDrain;
          end else if (out_pass_q[sel_q]) begin
            ctx_q.rows_written  <= stream_status_i[tree_sel_q].rows;
            ctx_q.bytes_written <= stream_status_i[tree_sel_q].bytes;
            if (stream_status_i[tree_sel_q].full) begin
              ctx_q.skip <= ctx_q.skip + stream_status_i[tree_sel_q].rows;
              seq_phase  <= PhSuspend;
            end else begin
              seq_phase <= PhComplete;
            end
          end else begin
            ctx_q.level <= merge_next_q[sel_q] ? ctx_q.level + RunLevelWidth'(1) : '0;
            seq_phase   <= PhReady;
          end
        end

        // Continuation beats, only when an address was given
        SeqSuspend: begin
          if (killed_q[sel_q]) begin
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

  // Descriptor beats arrive one cycle after their read
  always_ff @(posedge clk_i) begin
    if (seq_q == SeqLoad && load_q != 3'd0) begin
      stage_q[(routine_q==PhContDone)?2'd0 : 2'(load_q-3'd1)] <= desc_rdata;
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
      .raddr_i(encode(pick)),
      .rdata_o(ctx_rdata)
  );

  // ===========================================================================
  // Job table updates
  // ===========================================================================

  // Job errors end the job, first error wins
  function automatic logic kill_hit(job_id_t job, logic hit_valid, job_id_t j);
    return hit_valid && (job == j);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < MaxJobs; j++) begin
        phase_q[j]      <= PhFree;
        kind_q[j]       <= PktInvalid;
        status_q[j]     <= StatusOk;
        queue_q[j]      <= '0;
        cont_count_q[j] <= '0;
      end
      resume_q     <= '0;
      cont_ok_q    <= '0;
      killed_q     <= '0;
      merge_next_q <= '0;
      out_pass_q   <= '0;
      wide_q       <= '0;
      tree_q       <= '0;
      cont_error_q <= '0;
      older_q      <= '0;
    end else begin
      for (int j = 0; j < MaxJobs; j++) begin
        logic    kill;
        status_e kill_status;
        phase_e  phase_now;

        // Sequencer writes land a cycle late, so the events below act on
        // the phase that is being written
        phase_now = (seq_phase_we && sel_q == job_id_t'(j)) ? seq_phase : phase_q[j];
        phase_q[j] <= phase_now;
        if (seq_status_we && sel_q == job_id_t'(j) && !killed_q[j]) status_q[j] <= seq_status;

        kill        = 1'b0;
        kill_status = StatusMemoryError;

        // Error sources
        if (abort_valid_i && abort_ready_o && queue_q[j] == abort_queue_i) begin
          kill        = 1'b1;
          kill_status = StatusQueueError;
        end
        if (kill_hit(spm_err_i.job, spm_err_valid_i && ready_q, job_id_t'(j))) begin
          kill        = 1'b1;
          kill_status = spm_err_i.code;
        end
        if (kill_hit(wr_err_i.job, wr_err_valid_i && ready_q, job_id_t'(j))) begin
          kill        = 1'b1;
          kill_status = wr_err_i.code;
        end
        if (kill_hit(rd_err_i.job, rd_err_valid_i && ready_q, job_id_t'(j))) begin
          kill        = 1'b1;
          kill_status = rd_err_i.code;
        end
        if (fetch_done_valid && fetch_done.error && fetch_done.job == job_id_t'(j)) begin
          kill        = 1'b1;
          kill_status = StatusMemoryError;
        end
        for (int t = 0; t < NumTrees; t++) begin
          if (merge_done_valid_i[t] && merge_done_i[t].status != StatusOk &&
              merge_done_i[t].job == job_id_t'(j)) begin
            kill        = 1'b1;
            kill_status = merge_done_i[t].status;
          end
        end
        if (scan_done_valid_i && scan_done_i.status != StatusOk &&
            scan_done_i.job == job_id_t'(j)) begin
          kill        = 1'b1;
          kill_status = scan_done_i.status;
        end
        if (norm_done_valid_i && norm_done_i.status != StatusOk &&
            norm_done_i.job == job_id_t'(j)) begin
          kill        = 1'b1;
          kill_status = norm_done_i.status;
        end
        if (bsort_done_valid_i && bsort_done_i.status != StatusOk &&
            bsort_done_i.job == job_id_t'(j)) begin
          kill        = 1'b1;
          kill_status = bsort_done_i.status;
        end
        // A job waiting for its completion record still takes the error,
        // unless the record is being built in this cycle
        if (kill && valid[j] && !killed_q[j] && (!finishing[j] || phase_q[j] == PhComplete &&
            !(seq_q == SeqComplete && sel_q == job_id_t'(j)))) begin
          killed_q[j] <= 1'b1;
          status_q[j] <= kill_status;
        end

        // Continuation writes in flight
        if (cont_push && sel_q == job_id_t'(j)) begin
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
        unique case (phase_now)
          PhFetch: begin
            if (fetch_done_valid && fetch_done.job == job_id_t'(j)) begin
              phase_q[j] <= fetch_done.cont ? PhContDone : PhDescDone;
            end
          end
          PhRunning: begin
            if (pass_complete[j]) phase_q[j] <= PhPassDone;
          end
          PhSuspendWait: begin
            if (cont_count_q[j] == '0) begin
              phase_q[j] <= PhComplete;
              if (!killed_q[j] && !kill) begin
                status_q[j] <= cont_error_q[j] ? StatusMemoryError : StatusSuspended;
              end
            end
          end
          PhDrain: begin
            if (!wr_busy_i[j]) phase_q[j] <= PhComplete;
          end
          PhCmplWait: begin
            if (cmpl_rsp_valid_i && cmpl_rsp_i.job == job_id_t'(j)) begin
              phase_q[j] <= PhRetire;
              if (cmpl_rsp_i.error) status_q[j] <= StatusMemoryError;
            end
          end
          PhRetireWait: begin
            if (retire_valid_o && retire_ready_i && retire_o.job == job_id_t'(j)) begin
              phase_q[j] <= PhFree;
            end
          end
          default: ;
        endcase


        // Age: every job already in the table is older than a new one
        if (launch_take && launch_job == job_id_t'(j)) begin
          phase_q[j]      <= launch_bad ? PhComplete : PhFetch;
          kind_q[j]       <= launch_i.header.kind;
          status_q[j]     <= launch_bad ? StatusInvalidDescriptor : StatusOk;
          queue_q[j]      <= launch_i.queue_id;
          resume_q[j]     <= (launch_i.header.kind == PktResume);
          cont_ok_q[j]    <= 1'b0;
          killed_q[j]     <= 1'b0;
          merge_next_q[j] <= 1'b0;
          out_pass_q[j]   <= 1'b0;
          cont_error_q[j] <= 1'b0;
          for (int i = 0; i < MaxJobs; i++) begin
            older_q[i][j] <= valid[i];
            older_q[j][i] <= 1'b0;
          end
        end
      end

      // Flags set by the sequencer
      if (seq_q == SeqCont && cont_good) cont_ok_q[sel_q] <= 1'b1;
      if (seq_q == SeqCont && fetch_cmd_valid && fetch_cmd_ready) begin
        merge_next_q[sel_q] <= (stage_q[0][95:64] == ContPassMerge);
      end
      if (seq_q == SeqPlan && plan_done) begin
        wide_q[sel_q] <= plan.wide_rungen;
        if (!resume_q[sel_q]) merge_next_q[sel_q] <= 1'b0;
      end
      if (rungen_issue) begin
        out_pass_q[sel_q] <= (ctx_q.runs <= 64'd1);
        tree_q[sel_q]     <= 1'b1;
      end
      if (merge_issue) begin
        out_pass_q[sel_q] <= merge_to_output;
        tree_q[sel_q]     <= tree_sel_q;
      end
      if (seq_q == SeqPassDone) begin
        if (!killed_q[sel_q] && !out_pass_q[sel_q]) merge_next_q[sel_q] <= 1'b1;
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

  // ===========================================================================
  // Submodules
  // ===========================================================================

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
      .rd_req_o      (rd_req_o),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_rsp_i      (rd_rsp_i),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_ready_o(rd_rsp_ready_o)
  );

  opw_sched_res #(
      .Cfg(Cfg)
  ) u_res (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sel_i             (sel_q),
      .tree_i            (tree_sel_q),
      .wide_i            (wide_q[sel_q]),
      .rungen_issue_i    (rungen_issue),
      .merge_issue_i     (merge_issue),
      .release_i         (seq_q == SeqPassDone),
      .leaf_plan_i       (leaves_plan),
      .killed_i          (killed_q),
      .running_i         (running),
      .front_mbox_i      (front_mbox),
      .merge_mbox_i      (merge_mbox),
      .front_free_o      (front_free),
      .tree_free_o       (tree_free),
      .pool_fit_o        (pool_fit),
      .narrow_fit_o      (narrow_fit),
      .wide_fit_o        (wide_fit),
      .rungen_line_o     (rungen_line),
      .pool_line_o       (pool_line),
      .pass_complete_o   (pass_complete),
      .scan_done_i       (scan_done_valid_i),
      .norm_done_i       (norm_done_valid_i),
      .bsort_done_i      (bsort_done_valid_i),
      .merge_done_i      (merge_done_valid_i),
      .stream_done_i     ({stream_status_i[StreamMerge1].done, stream_status_i[StreamMerge0].done}),
      .merge_leaf_o      (merge_leaf_o),
      .merge_leaf_valid_o(merge_leaf_valid_o),
      .merge_leaf_ready_i(merge_leaf_ready_i)
  );

  opw_sched_cmd u_cmd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sel_i             (sel_q),
      .tree_i            (tree_sel_q),
      .ctx_i             (ctx_q),
      .stage_i           ({stage_q[3], stage_q[2], stage_q[1], stage_q[0]}),
      .rungen_issue_i    (rungen_issue),
      .merge_issue_i     (merge_issue),
      .cont_push_i       (cont_push),
      .complete_i        (seq_q == SeqComplete),
      .retire_i          (seq_q == SeqRetire),
      .rungen_line_i     (rungen_line),
      .pool_line_i       (pool_line),
      .merge_ways_i      (merge_ways),
      .merge_sets_i      (merge_sets),
      .merge_to_output_i (merge_to_output),
      .merge_out_base_i  (merge_out_base),
      .cont_beat_i       (beat_q),
      .merge_pass_i      (merge_next_q[sel_q]),
      .status_i          (status_q[sel_q]),
      .resume_i          (resume_q[sel_q] && cont_ok_q[sel_q]),
      .front_mbox_o      (front_mbox),
      .merge_mbox_o      (merge_mbox),
      .wr_mbox_o         (wr_mbox),
      .cmpl_mbox_o       (cmpl_mbox),
      .retire_mbox_o     (retire_mbox),
      .scan_cmd_o        (scan_cmd_o),
      .scan_cmd_valid_o  (scan_cmd_valid_o),
      .scan_cmd_ready_i  (scan_cmd_ready_i),
      .norm_cmd_o        (norm_cmd_o),
      .norm_cmd_valid_o  (norm_cmd_valid_o),
      .norm_cmd_ready_i  (norm_cmd_ready_i),
      .bsort_cmd_o       (bsort_cmd_o),
      .bsort_cmd_valid_o (bsort_cmd_valid_o),
      .bsort_cmd_ready_i (bsort_cmd_ready_i),
      .merge_cmd_o       (merge_cmd_o),
      .merge_cmd_valid_o (merge_cmd_valid_o),
      .merge_cmd_ready_i (merge_cmd_ready_i),
      .stream_cfg_o      (stream_cfg_o),
      .stream_cfg_valid_o(stream_cfg_valid_o),
      .wr_req_o          (wr_req_o),
      .wr_req_valid_o    (wr_req_valid_o),
      .wr_req_ready_i    (wr_req_ready_i),
      .cmpl_req_o        (cmpl_req_o),
      .cmpl_req_valid_o  (cmpl_req_valid_o),
      .cmpl_req_ready_i  (cmpl_req_ready_i),
      .retire_o          (retire_o),
      .retire_valid_o    (retire_valid_o),
      .retire_ready_i    (retire_ready_i)
  );

  opw_sched_plan #(
      .Cfg(Cfg)
  ) u_plan (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(plan_start),
      .kind_i(kind_q[sel_q]),
      .resume_i(resume_q[sel_q]),
      .cont_pass_i(merge_next_q[sel_q] ? ContPassMerge : ContPassRunGen),
      .cont_level_i(ctx_q.level),
      .job_i(job_of(stage_q[0])),
      .table_i(table_of(stage_q[1])),
      .cols_i({
        desc_cols_t'(stage_q[3][$bits(desc_cols_t)-1:0]),
        desc_cols_t'(stage_q[2][$bits(desc_cols_t)-1:0])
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

  launch_into_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_take |-> !valid[launch_job]);

  pick_in_service :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_q == SeqIdle && service_q != '0 |-> $onehot(
      pick
  ));

  retire_of_finishing_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_valid_o |-> phase_q[retire_o.job] inside {PhRetire, PhRetireWait});
`endif

endmodule
