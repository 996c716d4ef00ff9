// =============================================================================
// opw_merge_refill_issue.sv : Leaf runs and burst choice of the refill
// =============================================================================

module opw_merge_refill_issue
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t    Cfg        = OpwDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned ChunkLines = 16,
    parameter int unsigned Chunks     = 128,
    parameter int unsigned OwnChunks  = 2
) (
    input  logic                      clk_i,
    input  logic                      rst_sync_ni,
    input  logic                      flush_next_i,
    input  job_id_t                   job_i,
    input  pasid_t                    pasid_i,
    // leaf runs in memory
    input  mem_run_t                  run_i,
    input  leaf_t                     run_leaf_i,
    input  logic                      run_valid_i,
    output logic                      run_ready_o,
    output logic                      run_accept_o,
    input  mem_run_t                  next_run_i,
    // opw_rd bulk requests
    output rd_bulk_req_t              refill_req_o,
    output logic                      refill_req_valid_o,
    input  logic                      refill_req_ready_i,
    // chunk and list room
    input  logic                      free_valid_i,
    input  logic                      lists_ready_i,
    input  logic                      inflight_room_i,
    input  logic                      pop_frees_i,
    input  leaf_t                     pool_pop_leaf_i,
    input  logic                      favored_load_i,
    input  leaf_t                     favored_next_i,
    // issued burst
    output logic                      issue_o,
    output leaf_t                     issue_leaf_o,
    output logic         [       4:0] issue_beats_o,
    output logic                      issue_first_o,
    output logic         [       1:0] issue_first_lane_o,
    output logic         [Leaves-1:0] wants_o,
    output logic         [Leaves-1:0] key_clear_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  logic flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_i <= 1'b0;
    else flush_i <= flush_next_i;
  end

  localparam int unsigned SharedChunks = Chunks - OwnChunks * Leaves;
  localparam int unsigned HeldWidth = $clog2(Chunks) + 1;

  typedef logic [Leaves-1:0] leaf_mask_t;

  // Lowest set bit of a mask, from a prefix OR of log depth
  function automatic leaf_mask_t lowest(input leaf_mask_t mask);
    leaf_mask_t below;
    below = mask;
    for (int step = 1; step < Leaves; step = step * 2) below = below | (below << step);
    return mask & ~(below << 1);
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic       [Leaves-1:0] cur_valid_q;
  mem_run_t   [Leaves-1:0] cur_run_q;
  logic       [Leaves-1:0] cur_first_q;
  logic       [Leaves-1:0] nxt_valid_q;
  logic       [Leaves-1:0][HeldWidth-1:0] held_q;
  logic       [HeldWidth-1:0]             shared_used_q;

  // Flags of the choice, kept in step with the state above so that the pick
  // starts from flops and not from the run and count compares
  leaf_mask_t              held_low_q;
  leaf_mask_t              favored_mask_q;
  logic                    shared_room_q;
  leaf_mask_t              above_q;

  leaf_mask_t              wants;
  leaf_mask_t              guaranteed;
  leaf_mask_t              pick;
  logic                    issue;
  leaf_t                   issue_leaf;
  logic       [       4:0] issue_beats;
  logic                    favored_ok;

  rd_bulk_req_t            req_q;
  logic                    req_valid_q;
  logic                    load_req;

  // ===========================================================================
  // Request choice
  // ===========================================================================

  // Every accepted run has lines and the last burst ends the run, so a valid
  // current run always has lines left and no line count is compared here
  assign wants      = cur_valid_q;
  assign guaranteed = wants & held_low_q;
  assign favored_ok = ((favored_mask_q & wants & ~held_low_q) != '0) && shared_room_q;
  assign load_req   = !req_valid_q || refill_req_ready_i;

  // Guaranteed leaves are served round-robin from the one after the last issue
  leaf_mask_t guaranteed_above;

  assign guaranteed_above = guaranteed & above_q;

  always_comb begin
    if (guaranteed_above != '0) pick = lowest(guaranteed_above);
    else if (guaranteed != '0) pick = lowest(guaranteed);
    else pick = favored_mask_q;
  end

  assign issue = ((guaranteed != '0) || favored_ok) && load_req && free_valid_i && lists_ready_i &&
      inflight_room_i;

  always_comb begin
    issue_leaf = '0;
    for (int l = 0; l < Leaves; l++) begin
      if (pick[l]) issue_leaf = issue_leaf | leaf_t'(l);
    end
  end

  // Run fields of the picked leaf
  logic       [Leaves-1:0][4:0] leaf_beats;
  mem_run_t                     issue_run;
  logic                         issue_first;

  always_comb begin
    issue_run   = '0;
    issue_beats = '0;
    issue_first = 1'b0;
    for (int l = 0; l < Leaves; l++) begin
      leaf_beats[l] = (cur_run_q[l].lines < RunWidth'(ChunkLines)) ? cur_run_q[l].lines[4:0] :
          5'(ChunkLines);
      if (pick[l]) begin
        issue_run   = issue_run | cur_run_q[l];
        issue_beats = issue_beats | leaf_beats[l];
        issue_first = issue_first | cur_first_q[l];
      end
    end
  end

  // Run advance of the issuing leaf, formed once for all leaves
  mem_line_t  issue_next_line;
  run_count_t issue_next_lines;

  assign issue_next_line  = issue_run.line + mem_line_t'(issue_beats);
  assign issue_next_lines = issue_run.lines - RunWidth'(issue_beats);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      above_q     <= '0;
    end else if (load_req) begin
      req_valid_q <= issue;
      if (issue) begin
        for (int l = 0; l < Leaves; l++) above_q[l] <= (leaf_t'(l) > issue_leaf);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_req && issue) begin
      req_q.addr  <= {issue_run.line, 6'd0};
      req_q.beats <= 16'(issue_beats);
      req_q.pasid <= pasid_i;
      req_q.job   <= job_i;
    end
  end

  assign refill_req_o       = req_q;
  assign refill_req_valid_o = req_valid_q;

  assign issue_o            = issue;
  assign issue_leaf_o       = issue_leaf;
  assign issue_beats_o      = issue_beats;
  assign issue_first_o      = issue_first;
  assign issue_first_lane_o = issue_run.first_lane;
  assign wants_o            = wants;

  // ===========================================================================
  // Held chunks
  // ===========================================================================

  leaf_mask_t                     pop_leaf;
  logic       [HeldWidth-1:0]     issue_held;
  logic       [HeldWidth-1:0]     pop_held;
  logic                           shared_free;
  logic                           shared_take;
  logic       [HeldWidth-1:0]     shared_next;
  logic       [Leaves-1:0][HeldWidth-1:0] held_next;

  assign pop_leaf = pop_frees_i ? (leaf_mask_t'(1) << pool_pop_leaf_i) : '0;

  always_comb begin
    issue_held = '0;
    for (int l = 0; l < Leaves; l++) begin
      if (pick[l]) issue_held = issue_held | held_q[l];
    end
  end

  // Shared chunk count. At most one leaf frees and one takes a chunk a cycle,
  // so the count moves by the two terms of those leaves only.
  assign pop_held    = held_q[pool_pop_leaf_i];
  assign shared_free = pop_frees_i && (pop_held > HeldWidth'(OwnChunks));
  assign shared_take = issue && ((issue_held - HeldWidth'((pop_leaf & pick) != '0)) >=
      HeldWidth'(OwnChunks));
  assign shared_next = shared_used_q - HeldWidth'(shared_free) + HeldWidth'(shared_take);

  always_comb begin
    for (int l = 0; l < Leaves; l++) begin
      held_next[l] = held_q[l] - HeldWidth'(pop_leaf[l]) + HeldWidth'(issue && pick[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      held_low_q    <= '1;
      shared_used_q <= '0;
      shared_room_q <= 1'b1;
    end else if (flush_i) begin
      held_q        <= '0;
      held_low_q    <= '1;
      shared_used_q <= '0;
      shared_room_q <= 1'b1;
    end else begin
      for (int l = 0; l < Leaves; l++) begin
        held_q[l]     <= held_next[l];
        held_low_q[l] <= held_next[l] < HeldWidth'(OwnChunks);
      end
      shared_used_q <= shared_next;
      shared_room_q <= shared_next < HeldWidth'(SharedChunks);
    end
  end

  // The scan of the staged keys loads the favored leaf here, next to its use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      favored_mask_q <= leaf_mask_t'(1);
    end else if (favored_load_i) begin
      favored_mask_q <= leaf_mask_t'(1) << favored_next_i;
    end
  end

  // ===========================================================================
  // Leaf runs
  // ===========================================================================

  logic [Leaves-1:0] advance;
  logic [Leaves-1:0] accept;
  logic [Leaves-1:0] last_burst;

  assign run_ready_o  = !nxt_valid_q[run_leaf_i];
  assign run_accept_o = run_valid_i && run_ready_o;

  // A new run clears the staged key of its leaf, so that the leaf is favored
  for (genvar l = 0; l < Leaves; l++) begin : g_advance
    assign accept[l]      = run_accept_o && run_leaf_i == leaf_t'(l);
    assign last_burst[l]  = cur_run_q[l].lines <= RunWidth'(ChunkLines);
    assign advance[l]     = (issue && pick[l] && last_burst[l]) || !cur_valid_q[l];
    assign key_clear_o[l] = !flush_i && advance[l] && (nxt_valid_q[l] || accept[l]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= '0;
      nxt_valid_q <= '0;
      cur_first_q <= '0;
    end else if (flush_i) begin
      cur_valid_q <= '0;
      nxt_valid_q <= '0;
    end else begin
      for (int l = 0; l < Leaves; l++) begin
        if (issue && pick[l]) cur_first_q[l] <= 1'b0;
        if (advance[l]) begin
          if (nxt_valid_q[l]) begin
            cur_valid_q[l] <= 1'b1;
            cur_first_q[l] <= 1'b1;
            nxt_valid_q[l] <= accept[l];
          end else begin
            cur_valid_q[l] <= accept[l];
            cur_first_q[l] <= 1'b1;
          end
        end else if (accept[l]) begin
          nxt_valid_q[l] <= 1'b1;
        end
      end
    end
  end

  // A waiting next run is taken over only by the issuing leaf, because every
  // accepted run has lines and a current run never drops to zero lines
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Leaves; l++) begin
      if (advance[l]) begin
        if (nxt_valid_q[l]) begin
          cur_run_q[l] <= next_run_i;
        end else if (accept[l]) begin
          cur_run_q[l] <= run_i;
        end
      end else if (issue && pick[l]) begin
        cur_run_q[l].line  <= issue_next_line;
        cur_run_q[l].lines <= issue_next_lines;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refill_req_valid_o && !refill_req_ready_i |=> refill_req_valid_o && $stable(
      refill_req_o
  ));

  shared_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      shared_used_q <= HeldWidth'(SharedChunks));

  issue_wants :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> wants[issue_leaf]);

  next_by_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (advance & nxt_valid_q) != '0 |-> issue && (advance & nxt_valid_q) == (Leaves'(1) << issue_leaf));

  // Flags of the choice against the state they stand for
  leaf_mask_t lines_left;
  leaf_mask_t held_low_check;
  leaf_mask_t above_check;
  leaf_t      last_issue_q;
  leaf_t      favored_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_issue_q <= leaf_t'(Leaves - 1);
      favored_q    <= '0;
    end else begin
      if (load_req && issue) last_issue_q <= issue_leaf;
      if (favored_load_i) favored_q <= favored_next_i;
    end
  end

  always_comb begin
    for (int l = 0; l < Leaves; l++) begin
      lines_left[l]     = cur_run_q[l].lines != '0;
      held_low_check[l] = held_q[l] < HeldWidth'(OwnChunks);
      above_check[l]    = leaf_t'(l) > last_issue_q;
    end
  end

  current_has_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cur_valid_q & ~lines_left) == '0);

  held_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_low_q == held_low_check);

  shared_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      shared_room_q == (shared_used_q < HeldWidth'(SharedChunks)));

  favored_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      favored_mask_q == (leaf_mask_t'(1) << favored_q));

  above_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) above_q == above_check);

  one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(pick));

  next_behind_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (nxt_valid_q & ~cur_valid_q) == '0);
`endif

endmodule
