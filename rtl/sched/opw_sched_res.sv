// =============================================================================
// opw_sched_res.sv : Engine, stream and scratchpad segment ownership
// =============================================================================

module opw_sched_res
  import opw_pkg::*;
  import opw_sched_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // sequencer
    input  job_id_t                    sel_i,
    input  logic                       tree_i,              // tree of a merge pass
    input  logic                       wide_i,              // run generation needs 18 segments
    input  logic                       rungen_issue_i,
    input  logic                       merge_issue_i,
    input  logic                       release_i,           // end of the pass of sel_i
    input  leaf_plan_t                 leaf_plan_i,
    input  job_mask_t                  killed_i,
    input  job_mask_t                  running_i,
    input  logic                       front_mbox_i,        // a front-end command is waiting
    input  logic        [NumTrees-1:0] merge_mbox_i,
    output logic                       front_free_o,
    output logic        [NumTrees-1:0] tree_free_o,
    output logic                       pool_fit_o,
    output logic                       narrow_fit_o,
    output logic                       wide_fit_o,
    output spm_line_t                  rungen_line_o,
    output spm_line_t                  pool_line_o,
    output job_mask_t                  pass_complete_o,
    // engines
    input  logic                       scan_done_i,
    input  logic                       norm_done_i,
    input  logic                       bsort_done_i,
    input  logic        [NumTrees-1:0] merge_done_i,
    input  logic        [NumTrees-1:0] stream_done_i,
    output merge_leaf_t [NumTrees-1:0] merge_leaf_o,
    output logic        [NumTrees-1:0] merge_leaf_valid_o,
    input  logic        [NumTrees-1:0] merge_leaf_ready_i
);

  localparam int unsigned TotalSegments = SpmBanks * Cfg.SpmBankLines / SpmSegLines;
  localparam int unsigned PoolSegments = 2;
  localparam int unsigned NarrowSegments = 17;
  localparam int unsigned WideSegments = 18;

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
  logic      [NumTrees-1:0] merge_pend_q;
  logic      [NumTrees-1:0] stream_pend_q;
  logic      [NumTrees-1:0] stream_clear_q;  // done seen low since the load
  logic      [NumTrees-1:0] leaves_busy;
  seg_mask_t                seg_used_q;
  seg_mask_t [ MaxJobs-1:0] seg_owned_q;

  // A pass is complete when every engine of the job reported done and its
  // stream too, unless the job was killed, because a killed stream never ends
  always_comb begin
    for (int j = 0; j < MaxJobs; j++) begin
      logic front_open;
      logic tree_open;
      front_open = front_busy_q && (front_owner_q == job_id_t'(j)) &&
          (scan_pend_q || norm_pend_q || bsort_pend_q);
      tree_open = 1'b0;
      for (int t = 0; t < NumTrees; t++) begin
        if (tree_busy_q[t] && tree_owner_q[t] == job_id_t'(j)) begin
          tree_open |= merge_pend_q[t] || ((stream_pend_q[t] || leaves_busy[t]) && !killed_i[j]);
        end
      end
      pass_complete_o[j] = running_i[j] && !front_open && !tree_open;
    end
  end

  assign front_free_o = !front_busy_q && !front_mbox_i;

  always_comb begin
    for (int t = 0; t < NumTrees; t++) begin
      tree_free_o[t] = !tree_busy_q[t] && !merge_mbox_i[t] && !leaves_busy[t];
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
      merge_pend_q   <= '0;
      stream_pend_q  <= '0;
      stream_clear_q <= '0;
      seg_used_q     <= '0;
      seg_owned_q    <= '0;
    end else begin
      if (scan_done_i) scan_pend_q <= 1'b0;
      if (norm_done_i) norm_pend_q <= 1'b0;
      if (bsort_done_i) bsort_pend_q <= 1'b0;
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

      // Run generation takes the front end and both trees
      if (rungen_issue_i) begin
        front_busy_q               <= 1'b1;
        front_owner_q              <= sel_i;
        tree_busy_q                <= '1;
        tree_owner_q               <= {sel_i, sel_i};
        scan_pend_q                <= 1'b1;
        norm_pend_q                <= 1'b1;
        bsort_pend_q               <= 1'b1;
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
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .plan_i      (leaf_plan_i),
        .start_i     (merge_issue_i && (tree_i == 1'(t))),
        .kill_i      (tree_busy_q[t] && killed_i[tree_owner_q[t]]),
        .busy_o      (leaves_busy[t]),
        .leaf_o      (merge_leaf_o[t]),
        .leaf_valid_o(merge_leaf_valid_o[t]),
        .leaf_ready_i(merge_leaf_ready_i[t])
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
