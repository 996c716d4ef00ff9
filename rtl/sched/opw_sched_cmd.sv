// =============================================================================
// opw_sched_cmd.sv : Engine commands, stream loads and record mailboxes
// =============================================================================

module opw_sched_cmd
  import opw_pkg::*;
  import opw_sched_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_sync_ni,
    // sequencer
    input  job_id_t                       sel_i,
    input  logic                          tree_i,
    input  job_ctx_t                      ctx_i,
    input  beat_t        [           6:0] stage_i,             // descriptor beats 0 to 6
    input  logic                          rungen_issue_i,
    input  logic                          merge_issue_i,
    input  logic                          check_issue_i,
    input  logic                          part_issue_i,
    input  logic                          scatter_i,
    input  logic                          records_i,           // record scan of a partition
    input  logic                          build_issue_i,
    input  logic                          probe_issue_i,
    input  logic                          unmatched_issue_i,
    input  spm_line_t                     class_line_i,
    input  spm_line_t                     hjoin_line_i,
    input  logic                          cont_push_i,
    input  logic                          complete_i,
    input  logic                          retire_i,
    input  spm_line_t                     rungen_line_i,
    input  spm_line_t                     pool_line_i,
    input  logic         [           5:0] merge_ways_i,
    input  logic         [          15:0] merge_sets_i,
    input  logic                          merge_to_output_i,
    input  addr_t                         merge_out_base_i,
    input  logic         [           2:0] cont_beat_i,
    input  logic         [          31:0] cont_kind_i,
    input  tree_pos_t    [  NumTrees-1:0] positions_i,
    input  merge_ways_t  [  NumTrees-1:0] ways_i,
    input  status_e                       status_i,
    input  addr_t                         err_addr_i,
    input  err_src_e                      err_src_i,
    input  logic                          resume_i,
    output logic                          front_mbox_o,
    output logic         [  NumTrees-1:0] merge_mbox_o,
    output logic                          wr_mbox_o,
    output logic                          cmpl_mbox_o,
    output logic                          retire_mbox_o,
    // engines
    output scan_cmd_t                     scan_cmd_o,
    output logic                          scan_cmd_valid_o,
    input  logic                          scan_cmd_ready_i,
    output norm_cmd_t                     norm_cmd_o,
    output logic                          norm_cmd_valid_o,
    input  logic                          norm_cmd_ready_i,
    output bsort_cmd_t                    bsort_cmd_o,
    output logic                          bsort_cmd_valid_o,
    input  logic                          bsort_cmd_ready_i,
    output filt_cmd_t                     filt_cmd_o,
    output logic                          filt_cmd_valid_o,
    input  logic                          filt_cmd_ready_i,
    output part_cmd_t                     part_cmd_o,
    output logic                          part_cmd_valid_o,
    input  logic                          part_cmd_ready_i,
    output hjoin_cmd_t                    hjoin_cmd_o,
    output logic                          hjoin_cmd_valid_o,
    input  logic                          hjoin_cmd_ready_i,
    output merge_cmd_t   [  NumTrees-1:0] merge_cmd_o,
    output logic         [  NumTrees-1:0] merge_cmd_valid_o,
    input  logic         [  NumTrees-1:0] merge_cmd_ready_i,
    // opw_wr and opw_cmdq
    output stream_cfg_t  [NumStreams-1:0] stream_cfg_o,
    output logic         [NumStreams-1:0] stream_cfg_valid_o,
    output wr_ctrl_req_t                  wr_req_o,
    output logic                          wr_req_valid_o,
    input  logic                          wr_req_ready_i,
    output cmpl_req_t                     cmpl_req_o,
    output logic                          cmpl_req_valid_o,
    input  logic                          cmpl_req_ready_i,
    output retire_t                       retire_o,
    output logic                          retire_valid_o,
    input  logic                          retire_ready_i,
    output logic                          retire_take_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  desc_job_t              desc_job;
  desc_table_t [1:0]      desc_table;
  desc_cols_t  [1:0][1:0] desc_cols;
  logic                   scan_issue;
  logic                   probe_side;

  assign desc_job = desc_job_t'(stage_i[0][$bits(desc_job_t)-1:0]);
  for (genvar t = 0; t < 2; t++) begin : g_table
    assign desc_table[t] = desc_table_t'(stage_i[1+3*t][$bits(desc_table_t)-1:0]);
    assign desc_cols[t] = {
      desc_cols_t'(stage_i[3+3*t][$bits(desc_cols_t)-1:0]),
      desc_cols_t'(stage_i[2+3*t][$bits(desc_cols_t)-1:0])
    };
  end

  // A pass resumed from saved run positions emits no record twice, so the
  // writer and the tree drop nothing
  logic positional;
  assign positional = resume_i && merge_to_output_i && (ctx_i.cont_pass == ContPassMerge[2:0]);

  // Every scan-fed pass takes the scan, opw_norm and opw_filt
  assign scan_issue = rungen_issue_i || part_issue_i || build_issue_i || probe_issue_i;
  assign probe_side = probe_issue_i || part_issue_i && ctx_i.walk.side;

  // ===========================================================================
  // Mailbox valids
  // ===========================================================================

  logic                scan_mbox_q;
  logic                norm_mbox_q;
  logic                bsort_mbox_q;
  logic                filt_mbox_q;
  logic                part_mbox_q;
  logic                hjoin_mbox_q;
  logic [NumTrees-1:0] merge_mbox_q;
  logic                wr_mbox_q;
  logic                cmpl_mbox_q;
  logic                retire_mbox_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_mbox_q   <= 1'b0;
      norm_mbox_q   <= 1'b0;
      bsort_mbox_q  <= 1'b0;
      filt_mbox_q   <= 1'b0;
      part_mbox_q   <= 1'b0;
      hjoin_mbox_q  <= 1'b0;
      merge_mbox_q  <= '0;
      wr_mbox_q     <= 1'b0;
      cmpl_mbox_q   <= 1'b0;
      retire_mbox_q <= 1'b0;
    end else begin
      if (scan_cmd_ready_i) scan_mbox_q <= 1'b0;
      if (norm_cmd_ready_i) norm_mbox_q <= 1'b0;
      if (bsort_cmd_ready_i) bsort_mbox_q <= 1'b0;
      for (int t = 0; t < NumTrees; t++) begin
        if (merge_cmd_ready_i[t]) merge_mbox_q[t] <= 1'b0;
      end
      if (wr_req_ready_i) wr_mbox_q <= 1'b0;
      if (cmpl_req_ready_i) cmpl_mbox_q <= 1'b0;
      if (retire_ready_i) retire_mbox_q <= 1'b0;

      if (filt_cmd_ready_i) filt_mbox_q <= 1'b0;
      if (part_cmd_ready_i) part_mbox_q <= 1'b0;
      if (hjoin_cmd_ready_i) hjoin_mbox_q <= 1'b0;

      if (scan_issue) begin
        scan_mbox_q <= 1'b1;
        norm_mbox_q <= !records_i;
      end
      if (scan_issue || check_issue_i) filt_mbox_q <= 1'b1;
      if (rungen_issue_i) begin
        bsort_mbox_q <= 1'b1;
        merge_mbox_q <= '1;
      end
      if (part_issue_i) part_mbox_q <= 1'b1;
      if (build_issue_i || probe_issue_i || unmatched_issue_i) hjoin_mbox_q <= 1'b1;
      if (merge_issue_i) merge_mbox_q[tree_i] <= 1'b1;
      if (cont_push_i) wr_mbox_q <= 1'b1;
      if (complete_i) cmpl_mbox_q <= 1'b1;
      if (retire_i) retire_mbox_q <= 1'b1;
    end
  end

  assign scan_cmd_valid_o = scan_mbox_q;
  assign norm_cmd_valid_o = norm_mbox_q;
  assign bsort_cmd_valid_o = bsort_mbox_q;
  assign filt_cmd_valid_o = filt_mbox_q;
  assign part_cmd_valid_o = part_mbox_q;
  assign hjoin_cmd_valid_o = hjoin_mbox_q;
  assign merge_cmd_valid_o = merge_mbox_q;
  assign wr_req_valid_o = wr_mbox_q;
  assign cmpl_req_valid_o = cmpl_mbox_q;
  assign retire_valid_o = retire_mbox_q;
  assign retire_take_o = retire_mbox_q && retire_ready_i;
  assign front_mbox_o = scan_mbox_q || norm_mbox_q || bsort_mbox_q || filt_mbox_q || part_mbox_q;
  assign merge_mbox_o = merge_mbox_q;
  assign wr_mbox_o = wr_mbox_q;
  assign cmpl_mbox_o = cmpl_mbox_q;
  assign retire_mbox_o = retire_mbox_q;

  // ===========================================================================
  // Engine commands
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (scan_issue) begin
      scan_cmd_o <= records_i ? build_record_scan(
          sel_i, ctx_i, probe_side
      ) : build_scan(
          sel_i, ctx_i, desc_job, desc_table[probe_side], desc_cols[probe_side], probe_side
      );
      norm_cmd_o <= build_norm(sel_i, ctx_i, desc_job, desc_table, probe_side);
    end

    // Records of a partition were filtered when the table was read
    if (scan_issue || check_issue_i) begin
      filt_cmd_o <= build_filt(
          sel_i, ctx_i, desc_job, desc_table, desc_cols, check_issue_i, probe_side
      );
      if (records_i) filt_cmd_o.num_predicates <= '0;
    end
    if (part_issue_i) begin
      part_cmd_o <= build_part(sel_i, ctx_i, desc_job, scatter_i, class_line_i);
    end
    if (build_issue_i) begin
      hjoin_cmd_o <= build_hjoin(sel_i, ctx_i, desc_job, desc_table, HjoinBuild, class_line_i);
    end
    if (probe_issue_i || unmatched_issue_i) begin
      hjoin_cmd_o <= build_hjoin(
          sel_i,
          ctx_i,
          desc_job,
          desc_table,
          probe_issue_i ? HjoinProbe : HjoinUnmatched,
          hjoin_line_i
      );
    end

    if (rungen_issue_i) begin
      bsort_cmd_o    <= build_bsort(sel_i, ctx_i, rungen_line_i);
      merge_cmd_o[0] <= build_rungen_merge(1'b0, sel_i, ctx_i, rungen_line_i);
      merge_cmd_o[1] <= build_rungen_merge(1'b1, sel_i, ctx_i, rungen_line_i);
    end

    if (merge_issue_i) begin
      merge_cmd_o[tree_i]           <= '0;
      merge_cmd_o[tree_i].job       <= sel_i;
      merge_cmd_o[tree_i].pasid     <= ctx_i.pasid;
      merge_cmd_o[tree_i].src       <= MergeFromMemory;
      merge_cmd_o[tree_i].dst       <= MergeToStream;
      merge_cmd_o[tree_i].shape     <= ctx_i.shape;
      merge_cmd_o[tree_i].ways      <= merge_ways_i;
      merge_cmd_o[tree_i].sets      <= merge_sets_i;
      merge_cmd_o[tree_i].pool_base <= pool_line_i;
      if (merge_to_output_i) begin
        merge_cmd_o[tree_i].positions   <= 1'b1;
        merge_cmd_o[tree_i].limit_bytes <= ctx_i.output_size;
        merge_cmd_o[tree_i].rec_bytes   <= ctx_i.out_bytes;
        merge_cmd_o[tree_i].skip        <= positional ? '0 : ctx_i.skip;
      end
    end
  end

  // ===========================================================================
  // Stream loads
  // ===========================================================================

  stream_cfg_t [NumTrees-1:0] stream_cfg_q;
  logic        [NumTrees-1:0] stream_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_load_q <= '0;
    end else begin
      stream_load_q <= '0;
      if (rungen_issue_i) stream_load_q[RunGenTree] <= 1'b1;
      if (merge_issue_i) stream_load_q[tree_i] <= 1'b1;
    end
  end

  // One run goes straight to the output region, more runs go to area A
  always_ff @(posedge clk_i) begin
    if (rungen_issue_i) begin
      stream_cfg_q[RunGenTree]           <= '0;
      stream_cfg_q[RunGenTree].job       <= sel_i;
      stream_cfg_q[RunGenTree].pasid     <= ctx_i.pasid;
      stream_cfg_q[RunGenTree].shape     <= ctx_i.shape;
      stream_cfg_q[RunGenTree].out_bytes <= ctx_i.out_bytes;
      if (ctx_i.runs <= 64'd1) begin
        stream_cfg_q[RunGenTree].base         <= ctx_i.output_base;
        stream_cfg_q[RunGenTree].limit_bytes  <= ctx_i.output_size;
        stream_cfg_q[RunGenTree].compact      <= 1'b1;
        stream_cfg_q[RunGenTree].skip_records <= ctx_i.skip;
      end else begin
        stream_cfg_q[RunGenTree].base        <= ctx_i.scratch_base;
        stream_cfg_q[RunGenTree].limit_bytes <= ctx_i.area_bytes;
      end
    end

    if (merge_issue_i) begin
      stream_cfg_q[tree_i]           <= '0;
      stream_cfg_q[tree_i].job       <= sel_i;
      stream_cfg_q[tree_i].pasid     <= ctx_i.pasid;
      stream_cfg_q[tree_i].shape     <= ctx_i.shape;
      stream_cfg_q[tree_i].out_bytes <= ctx_i.out_bytes;
      if (merge_to_output_i) begin
        stream_cfg_q[tree_i].base         <= ctx_i.output_base;
        stream_cfg_q[tree_i].limit_bytes  <= ctx_i.output_size;
        stream_cfg_q[tree_i].compact      <= 1'b1;
        stream_cfg_q[tree_i].skip_records <= positional ? '0 : ctx_i.skip;
      end else begin
        stream_cfg_q[tree_i].base        <= merge_out_base_i;
        stream_cfg_q[tree_i].limit_bytes <= ctx_i.area_bytes;
      end
    end
  end

  // A muted probe only sets the match bits for the unmatched pass it resumes
  stream_cfg_t join_cfg_q;
  logic        join_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) join_load_q <= 1'b0;
    else join_load_q <= probe_issue_i || unmatched_issue_i;
  end

  always_ff @(posedge clk_i) begin
    if (probe_issue_i) begin
      join_cfg_q <=
          build_join_stream(sel_i, ctx_i, desc_job, ctx_i.probe_muted ? '1 : ctx_i.cursor);
    end
    if (unmatched_issue_i) join_cfg_q <= build_join_stream(sel_i, ctx_i, desc_job, ctx_i.cursor);
  end

  // Partition output goes through the burst write client, not a stream
  assign stream_cfg_o       = {stream_cfg_t'('0), join_cfg_q, stream_cfg_q};
  assign stream_cfg_valid_o = {1'b0, join_load_q, stream_load_q};

  // ===========================================================================
  // Continuation, completion and retire
  // ===========================================================================

  // Reads only the addresses of the context
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic addr_t logged_addr(job_ctx_t ctx, status_e status, err_src_e source,
                                        addr_t reported);
    unique case (status)
      StatusInvalidDescriptor: return ctx.descriptor_addr;
      StatusScratchOverflow:   return ctx.scratch_base;
      StatusMemoryError: begin
        unique case (source)
          ErrContinuation, ErrContinuationCmpl: return ctx.continuation_addr;
          default:                              return reported;
        endcase
      end
      default:                 return '0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Record writes and retire
  // ===========================================================================

  // Beats 1 to 4 of the continuation of a suspended merge pass hold the run
  // positions of its tree, eight 64-bit fields a beat
  logic  positions_saved;
  beat_t cont_data;

  assign positions_saved = (cont_kind_i == ContPassMerge);

  always_comb begin
    cont_data = '0;
    if (cont_beat_i == '0) begin
      cont_data = build_continuation(ctx_i, cont_kind_i);
      if (positions_saved) cont_data[415:384] = 32'(ways_i[tree_i]);
    end else if (positions_saved && cont_beat_i <= 3'd4) begin
      for (int k = 0; k < 8; k++) begin
        cont_data[64*k+:64] = 64'(positions_i[tree_i][8*(32'(cont_beat_i)-1)+k]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cont_push_i) begin
      wr_req_o           <= '0;
      wr_req_o.addr      <= ctx_i.continuation_addr + addr_t'({cont_beat_i, 6'd0});
      wr_req_o.data      <= cont_data;
      wr_req_o.strb      <= '1;
      wr_req_o.pasid     <= ctx_i.pasid;
      wr_req_o.job       <= sel_i;
      wr_req_o.job_write <= 1'b1;
      wr_req_o.tag       <= QueueIdWidth'(sel_i);
    end

    if (complete_i) begin
      cmpl_req_o.job    <= sel_i;
      cmpl_req_o.pasid  <= ctx_i.pasid;
      cmpl_req_o.addr   <= ctx_i.completion_addr;
      cmpl_req_o.record <= build_completion(ctx_i, status_i);
    end

    if (retire_i) begin
      retire_o.queue_id     <= ctx_i.queue_id;
      retire_o.origin_queue <= ctx_i.origin_queue;
      retire_o.resume       <= resume_i;
      retire_o.packet_index <= ctx_i.packet_index;
      retire_o.job          <= sel_i;
      retire_o.status       <= status_i;
      retire_o.err_addr     <= logged_addr(ctx_i, status_i, err_src_i, err_addr_i);
      retire_o.cmpl_error   <= has_cmpl_error(err_src_i);
      retire_o.cmpl_addr    <= ctx_i.completion_addr;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  retire_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_valid_o && !retire_ready_i |=> retire_valid_o && $stable(
      retire_o
  ));

  cmpl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmpl_req_valid_o && !cmpl_req_ready_i |=> cmpl_req_valid_o && $stable(
      cmpl_req_o
  ));

  wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));

  scan_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_cmd_valid_o && !scan_cmd_ready_i |=> scan_cmd_valid_o && $stable(
      scan_cmd_o
  ));

  no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rungen_issue_i |-> !front_mbox_o && merge_mbox_q == '0) and
      (scan_issue || check_issue_i |-> !front_mbox_o) and
      (build_issue_i || probe_issue_i || unmatched_issue_i |-> !hjoin_mbox_q) and
      (merge_issue_i |-> !merge_mbox_q[tree_i]) and
      (cont_push_i |-> !wr_mbox_q || wr_req_ready_i) and
      (complete_i |-> !cmpl_mbox_q) and (retire_i |-> !retire_mbox_q));
`endif

endmodule
