// =============================================================================
// opw_sched_res.sv : Engine, stream and scratchpad segment ownership
// =============================================================================

module opw_sched_res
  import opw_pkg::*;
  import opw_sched_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_sync_ni,
    // sequencer
    input  job_id_t                         sel_i,
    input  logic                            tree_i,              // tree of a merge pass
    input  logic                            wide_i,              // run generation needs 18 segments
    input  logic                            rungen_issue_i,
    input  logic                            merge_issue_i,
    input  logic                            check_issue_i,       // filter program check
    input  logic                            part_issue_i,        // histogram or scatter
    input  logic                            scatter_i,
    input  logic                            build_issue_i,
    input  logic                            probe_issue_i,
    input  logic                            unmatched_issue_i,
    input  logic                            records_i,           // no normalizer in the pass
    input  logic        [SegClassWidth-1:0] class_i,             // segments of a partition or build
    input  logic                            release_i,           // end of the pass of sel_i
    input  logic                            leaf_hold_i,         // the pass suspended
    input  logic                            leaf_done_i,         // its continuation is out
    input  logic                            job_end_i,           // sel_i gives up the hash table
    input  leaf_plan_t                      leaf_plan_i,
    input  job_mask_t                       killed_i,
    input  job_mask_t                       running_i,
    input  logic                            front_mbox_i,        // a front-end command is waiting
    input  logic        [     NumTrees-1:0] merge_mbox_i,
    output logic                            front_free_o,
    output logic        [     NumTrees-1:0] tree_free_o,
    output logic                            pool_fit_o,
    output logic                            narrow_fit_o,
    output logic                            wide_fit_o,
    output logic        [NumSegClasses-1:0] class_fit_o,
    output logic                            hjoin_free_o,
    output logic                            join_stream_free_o,
    output spm_line_t                       class_line_o,
    output spm_line_t                       hjoin_line_o,
    output spm_line_t                       rungen_line_o,
    output spm_line_t                       pool_line_o,
    output job_mask_t                       pass_complete_o,
    output logic                            part_hold_o,         // histogram kept for its scatter
    output job_id_t                         part_holder_o,
    // engines
    input  logic                            scan_done_i,
    input  logic                            norm_done_i,
    input  logic                            bsort_done_i,
    input  logic                            filt_done_i,
    input  logic                            part_done_i,
    input  logic                            hjoin_done_i,
    input  logic                            join_stream_done_i,
    input  logic        [     NumTrees-1:0] merge_done_i,
    input  logic        [     NumTrees-1:0] stream_done_i,
    output merge_leaf_t [     NumTrees-1:0] merge_leaf_o,
    output logic        [     NumTrees-1:0] merge_leaf_valid_o,
    input  logic        [     NumTrees-1:0] merge_leaf_ready_i,
    // saved run positions
    output logic        [     NumTrees-1:0] position_read_o,
    output job_id_t     [     NumTrees-1:0] position_job_o,
    output pos_word_t   [     NumTrees-1:0] position_word_o,
    input  logic        [     NumTrees-1:0] position_grant_i,
    input  logic        [     NumTrees-1:0] position_valid_i,
    input  leaf_pos_t   [              7:0] position_data_i,
    output logic        [     NumTrees-1:0] refused_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned TotalSegments = SpmBanks * Cfg.SpmBankLines / SpmSegLines;
  localparam int unsigned PoolSegments = 2;
  localparam int unsigned NarrowSegments = rungen_area_segments(TotalSegments, 1'b0);
  localparam int unsigned WideSegments = rungen_area_segments(TotalSegments, 1'b1);

  typedef logic [SpmSegments-1:0] seg_mask_t;

  // ===========================================================================
  // Owners and pending completions
  // ===========================================================================

  logic                     front_busy_q;
  job_id_t                  front_owner_q;
  logic      [NumTrees-1:0] tree_busy_q;
  job_id_t   [NumTrees-1:0] tree_owner_q;
  logic                     scan_pend_q;
  logic                     norm_pend_q;
  logic                     bsort_pend_q;
  logic                     filt_pend_q;
  logic                     part_pend_q;
  logic                     hjoin_busy_q;
  job_id_t                  hjoin_owner_q;
  logic                     hjoin_pend_q;
  logic                     join_pend_q;
  logic                     join_clear_q;
  seg_mask_t                hjoin_seg_q;
  spm_line_t                hjoin_line_q;
  logic      [NumTrees-1:0] merge_pend_q;
  logic      [NumTrees-1:0] stream_pend_q;
  logic      [NumTrees-1:0] stream_clear_q;  // done seen low since the load
  logic      [NumTrees-1:0] leaves_busy;
  seg_mask_t                seg_used_q;
  seg_mask_t [ MaxJobs-1:0] seg_owned_q;
  logic                     part_hold_q;
  job_id_t                  part_holder_q;

  // opw_part keeps the counts of a histogram pass for the scatter of the same
  // job, so no other histogram may start in between
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_hold_q   <= 1'b0;
      part_holder_q <= '0;
    end else begin
      if (part_issue_i && !scatter_i) begin
        part_hold_q   <= 1'b1;
        part_holder_q <= sel_i;
      end else if (part_issue_i && part_holder_q == sel_i) begin
        part_hold_q <= 1'b0;
      end else if (job_end_i && part_holder_q == sel_i) begin
        part_hold_q <= 1'b0;
      end else if (part_hold_q && killed_i[part_holder_q]) begin
        part_hold_q <= 1'b0;
      end
    end
  end

  assign part_hold_o   = part_hold_q;
  assign part_holder_o = part_holder_q;

  // A pass is complete when every engine of the job reported done and its
  // stream too, unless the job was killed, because a killed stream never ends
  always_comb begin
    for (int j = 0; j < MaxJobs; j++) begin
      logic front_open;
      logic tree_open;
      front_open = front_busy_q && (front_owner_q == job_id_t'(j)) &&
          (scan_pend_q || norm_pend_q || bsort_pend_q || filt_pend_q || part_pend_q);
      tree_open = hjoin_busy_q && (hjoin_owner_q == job_id_t'(j)) &&
          (hjoin_pend_q || join_pend_q && !killed_i[j]);
      for (int t = 0; t < NumTrees; t++) begin
        if (tree_busy_q[t] && tree_owner_q[t] == job_id_t'(j)) begin
          tree_open |= merge_pend_q[t] || ((stream_pend_q[t] || leaves_busy[t]) && !killed_i[j]);
        end
      end
      pass_complete_o[j] = running_i[j] && !front_open && !tree_open;
    end
  end

  assign front_free_o = !front_busy_q && !front_mbox_i;
  assign hjoin_free_o = !hjoin_busy_q;
  assign join_stream_free_o = !join_pend_q;
  assign hjoin_line_o = hjoin_line_q;

  // ===========================================================================
  // Run positions of a suspended merge pass
  // ===========================================================================

  // A tree whose pass suspended keeps its run positions until the job has
  // written them to its continuation, so it is not given out before then
  logic [NumTrees-1:0] leaf_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_hold_q <= '0;
    end else begin
      for (int t = 0; t < NumTrees; t++) begin
        if (release_i && leaf_hold_i && tree_busy_q[t] && tree_owner_q[t] == sel_i) begin
          leaf_hold_q[t] <= 1'b1;
        end else if ((leaf_done_i && tree_owner_q[t] == sel_i) || killed_i[tree_owner_q[t]]) begin
          leaf_hold_q[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumTrees; t++) begin
      tree_free_o[t] = !tree_busy_q[t] && !merge_mbox_i[t] && !leaves_busy[t] && !leaf_hold_q[t];
    end
  end

  // ===========================================================================
  // Scratchpad segments
  // ===========================================================================

  // Lowest base of a free contiguous span of the given size
  function automatic logic [SpmSegments:0] first_fit(seg_mask_t used, int unsigned size);
    seg_mask_t                 mask;
    logic      [SpmSegments:0] fit;
    mask = (SpmSegments'(1) << size) - SpmSegments'(1);
    fit  = '0;
    for (int s = SpmSegments - 1; s >= 0; s--) begin
      if ((32'(s) + size <= TotalSegments) && (((used >> s) & mask) == '0)) begin
        fit = {1'b1, SpmSegments'(1) << s};
      end
    end
    return fit;
  endfunction

  function automatic spm_line_t seg_line(seg_mask_t onehot);
    spm_line_t line;
    line = '0;
    for (int s = 0; s < SpmSegments; s++) begin
      if (onehot[s]) line = spm_line_t'(s * SpmSegLines);
    end
    return line;
  endfunction

  function automatic seg_mask_t seg_span(seg_mask_t onehot, int unsigned size);
    return onehot * ((SpmSegments'(1) << size) - SpmSegments'(1));
  endfunction

  logic      [SpmSegments:0] pool_fit;
  logic      [SpmSegments:0] narrow_fit;
  logic      [SpmSegments:0] wide_fit;
  seg_mask_t                 rungen_span;
  seg_mask_t                 pool_span;

  assign pool_fit = first_fit(seg_used_q, PoolSegments);
  assign narrow_fit = first_fit(seg_used_q, NarrowSegments);
  assign wide_fit = first_fit(seg_used_q, WideSegments);
  assign pool_fit_o = pool_fit[SpmSegments];
  assign narrow_fit_o = narrow_fit[SpmSegments];
  assign wide_fit_o = wide_fit[SpmSegments];
  assign rungen_span = wide_i ? seg_span(
      wide_fit[SpmSegments-1:0], WideSegments
  ) : seg_span(
      narrow_fit[SpmSegments-1:0], NarrowSegments
  );
  assign pool_span = seg_span(pool_fit[SpmSegments-1:0], PoolSegments);
  assign rungen_line_o = seg_line(wide_i ? wide_fit[SpmSegments-1:0] : narrow_fit[SpmSegments-1:0]);
  assign pool_line_o = seg_line(pool_fit[SpmSegments-1:0]);

  // Lowest free aligned block of 2^m segments, for every class m
  logic      [NumSegClasses-1:0][SpmSegments-1:0] class_base;
  logic      [NumSegClasses-1:0][SpmSegments-1:0] class_block;
  seg_mask_t                                      class_span;

  always_comb begin
    for (int m = 0; m < NumSegClasses; m++) begin
      seg_mask_t block;
      block          = (SpmSegments'(1) << (1 << m)) - SpmSegments'(1);
      class_base[m]  = '0;
      class_block[m] = '0;
      class_fit_o[m] = 1'b0;
      for (int s = SpmSegments - (1 << m); s >= 0; s -= (1 << m)) begin
        if ((32'(s) + (1 << m) <= TotalSegments) && ((seg_used_q & (block << s)) == '0)) begin
          class_base[m]  = SpmSegments'(1) << s;
          class_block[m] = block << s;
          class_fit_o[m] = 1'b1;
        end
      end
    end
    class_span   = class_block[class_i];
    class_line_o = seg_line(class_base[class_i]);
  end

  // ===========================================================================
  // Ownership updates
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_busy_q   <= 1'b0;
      front_owner_q  <= '0;
      tree_busy_q    <= '0;
      tree_owner_q   <= '0;
      scan_pend_q    <= 1'b0;
      norm_pend_q    <= 1'b0;
      bsort_pend_q   <= 1'b0;
      filt_pend_q    <= 1'b0;
      part_pend_q    <= 1'b0;
      hjoin_busy_q   <= 1'b0;
      hjoin_owner_q  <= '0;
      hjoin_pend_q   <= 1'b0;
      join_pend_q    <= 1'b0;
      join_clear_q   <= 1'b0;
      hjoin_seg_q    <= '0;
      hjoin_line_q   <= '0;
      merge_pend_q   <= '0;
      stream_pend_q  <= '0;
      stream_clear_q <= '0;
      seg_used_q     <= '0;
      seg_owned_q    <= '0;
    end else begin
      if (scan_done_i) scan_pend_q <= 1'b0;
      if (norm_done_i) norm_pend_q <= 1'b0;
      if (bsort_done_i) bsort_pend_q <= 1'b0;
      if (filt_done_i) filt_pend_q <= 1'b0;
      if (part_done_i) part_pend_q <= 1'b0;
      if (hjoin_done_i) hjoin_pend_q <= 1'b0;
      if (!join_stream_done_i) join_clear_q <= 1'b1;
      if (join_clear_q && join_stream_done_i) join_pend_q <= 1'b0;
      for (int t = 0; t < NumTrees; t++) begin
        if (merge_done_i[t]) merge_pend_q[t] <= 1'b0;
        if (!stream_done_i[t]) stream_clear_q[t] <= 1'b1;
        if (stream_clear_q[t] && stream_done_i[t]) stream_pend_q[t] <= 1'b0;
      end

      // Release at the end of a pass
      if (release_i) begin
        if (front_owner_q == sel_i) front_busy_q <= 1'b0;
        for (int t = 0; t < NumTrees; t++) begin
          if (tree_owner_q[t] == sel_i) tree_busy_q[t] <= 1'b0;
        end
        seg_used_q         <= seg_used_q & ~seg_owned_q[sel_i];
        seg_owned_q[sel_i] <= '0;
      end

      // The hash table lives from the build to the job's last join pass
      if (job_end_i && hjoin_busy_q && hjoin_owner_q == sel_i) begin
        hjoin_busy_q <= 1'b0;
        seg_used_q   <= (release_i ? seg_used_q & ~seg_owned_q[sel_i] : seg_used_q) & ~hjoin_seg_q;
        hjoin_seg_q  <= '0;
      end

      // Front-end passes of partition and join, and the filter check
      if (check_issue_i || part_issue_i || build_issue_i || probe_issue_i) begin
        front_busy_q  <= 1'b1;
        front_owner_q <= sel_i;
        filt_pend_q   <= 1'b1;
        scan_pend_q   <= !check_issue_i;
        norm_pend_q   <= !check_issue_i && !records_i;
      end
      if (part_issue_i) begin
        part_pend_q        <= 1'b1;
        seg_used_q         <= seg_used_q | class_span;
        seg_owned_q[sel_i] <= class_span;
      end
      if (build_issue_i) begin
        hjoin_busy_q  <= 1'b1;
        hjoin_owner_q <= sel_i;
        hjoin_seg_q   <= class_span;
        hjoin_line_q  <= class_line_o;
        seg_used_q    <= seg_used_q | class_span;
      end
      if (build_issue_i || probe_issue_i || unmatched_issue_i) hjoin_pend_q <= 1'b1;
      if (probe_issue_i || unmatched_issue_i) begin
        join_pend_q  <= 1'b1;
        join_clear_q <= 1'b0;
      end

      // Run generation takes the front end and both trees
      if (rungen_issue_i) begin
        front_busy_q               <= 1'b1;
        front_owner_q              <= sel_i;
        tree_busy_q                <= '1;
        tree_owner_q               <= {sel_i, sel_i};
        scan_pend_q                <= 1'b1;
        norm_pend_q                <= 1'b1;
        bsort_pend_q               <= 1'b1;
        filt_pend_q                <= 1'b1;
        merge_pend_q               <= '1;
        stream_pend_q[RunGenTree]  <= 1'b1;
        stream_clear_q[RunGenTree] <= 1'b0;
        seg_used_q                 <= seg_used_q | rungen_span;
        seg_owned_q[sel_i]         <= rungen_span;
      end

      if (merge_issue_i) begin
        tree_busy_q[tree_i]    <= 1'b1;
        tree_owner_q[tree_i]   <= sel_i;
        merge_pend_q[tree_i]   <= 1'b1;
        stream_pend_q[tree_i]  <= 1'b1;
        stream_clear_q[tree_i] <= 1'b0;
        seg_used_q             <= seg_used_q | pool_span;
        seg_owned_q[sel_i]     <= pool_span;
      end
    end
  end

  // ===========================================================================
  // Leaf generators
  // ===========================================================================

  for (genvar t = 0; t < NumTrees; t++) begin : g_leaves
    opw_sched_leaves u_leaves (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .plan_i          (leaf_plan_i),
        .start_i         (merge_issue_i && (tree_i == 1'(t))),
        .kill_i          (tree_busy_q[t] && killed_i[tree_owner_q[t]]),
        .busy_o          (leaves_busy[t]),
        .leaf_o          (merge_leaf_o[t]),
        .leaf_valid_o    (merge_leaf_valid_o[t]),
        .leaf_ready_i    (merge_leaf_ready_i[t]),
        .position_read_o (position_read_o[t]),
        .position_job_o  (position_job_o[t]),
        .position_word_o (position_word_o[t]),
        .position_grant_i(position_grant_i[t]),
        .position_valid_i(position_valid_i[t]),
        .position_data_i (position_data_i),
        .refused_o       (refused_o[t])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  rungen_needs_free_engines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rungen_issue_i |-> !front_busy_q && tree_busy_q == '0);

  merge_needs_free_tree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_issue_i |-> !tree_busy_q[tree_i]);

  held_tree_not_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_issue_i |-> !leaf_hold_q[tree_i]);

  segments_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rungen_issue_i |-> (seg_used_q & rungen_span) == '0) and
      (merge_issue_i |-> (seg_used_q & pool_span) == '0));

  segments_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rungen_issue_i |-> (wide_i ? wide_fit_o : narrow_fit_o)) and
      (merge_issue_i |-> pool_fit_o));
`endif

endmodule
