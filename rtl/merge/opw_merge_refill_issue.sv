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
    input  logic                      rst_ni,
    input  logic                      flush_i,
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

  localparam int unsigned SharedChunks = Chunks - OwnChunks * Leaves;
  localparam int unsigned HeldWidth = $clog2(Chunks) + 1;

  // ===========================================================================
  // State
  // ===========================================================================

  logic         [Leaves-1:0] cur_valid_q;
  mem_run_t     [Leaves-1:0] cur_run_q;
  logic         [Leaves-1:0] cur_first_q;
  logic         [Leaves-1:0] nxt_valid_q;
  logic         [Leaves-1:0][HeldWidth-1:0] held_q;
  logic         [HeldWidth-1:0]             shared_used_q;
  leaf_t                     favored_q;

  logic         [Leaves-1:0] wants;
  logic         [Leaves-1:0] guaranteed;
  logic                      issue;
  leaf_t                     issue_leaf;
  leaf_t                     last_issue_q;
  logic         [       4:0] issue_beats;
  logic                      favored_ok;

  rd_bulk_req_t              req_q;
  logic                      req_valid_q;
  logic                      load_req;

  // ===========================================================================
  // Request choice
  // ===========================================================================

  always_comb begin
    for (int l = 0; l < Leaves; l++) begin
      wants[l]      = cur_valid_q[l] && (cur_run_q[l].lines != '0);
      guaranteed[l] = wants[l] && (held_q[l] < HeldWidth'(OwnChunks));
    end
  end

  assign favored_ok = wants[favored_q] && (held_q[favored_q] >= HeldWidth'(OwnChunks)) &&
      (shared_used_q < HeldWidth'(SharedChunks));

  assign load_req = !req_valid_q || refill_req_ready_i;

  always_comb begin
    issue      = 1'b0;
    issue_leaf = favored_q;
    for (int k = Leaves; k >= 1; k--) begin
      leaf_t candidate;
      candidate = last_issue_q + leaf_t'(k);
      if (guaranteed[candidate]) begin
        issue      = 1'b1;
        issue_leaf = candidate;
      end
    end
    if (!issue && favored_ok) issue = 1'b1;
    issue = issue && load_req && free_valid_i && lists_ready_i && inflight_room_i;
  end

  assign issue_beats = (cur_run_q[issue_leaf].lines < RunWidth'(ChunkLines)) ?
      cur_run_q[issue_leaf].lines[4:0] : 5'(ChunkLines);

  // Run advance of the issuing leaf, formed once for all leaves
  mem_line_t  issue_next_line;
  run_count_t issue_next_lines;

  assign issue_next_line  = cur_run_q[issue_leaf].line + mem_line_t'(issue_beats);
  assign issue_next_lines = cur_run_q[issue_leaf].lines - RunWidth'(issue_beats);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      last_issue_q <= leaf_t'(Leaves - 1);
    end else if (load_req) begin
      req_valid_q <= issue;
      if (issue) last_issue_q <= issue_leaf;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_req && issue) begin
      req_q.addr  <= {cur_run_q[issue_leaf].line, 6'd0};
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
  assign issue_first_o      = cur_first_q[issue_leaf];
  assign issue_first_lane_o = cur_run_q[issue_leaf].first_lane;
  assign wants_o            = wants;

  // ===========================================================================
  // Held chunks
  // ===========================================================================

  logic [HeldWidth-1:0] issue_held;
  logic                 shared_free;
  logic                 shared_take;

  // Shared chunk count. At most one leaf frees and one takes a chunk a cycle,
  // so the count moves by the two terms of those leaves only.
  assign issue_held = held_q[issue_leaf] - HeldWidth'(pop_frees_i && (pool_pop_leaf_i == issue_leaf));
  assign shared_free = pop_frees_i && (held_q[pool_pop_leaf_i] > HeldWidth'(OwnChunks));
  assign shared_take = issue && (issue_held >= HeldWidth'(OwnChunks));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      shared_used_q <= '0;
    end else if (flush_i) begin
      held_q        <= '0;
      shared_used_q <= '0;
    end else begin
      for (int l = 0; l < Leaves; l++) begin
        logic [HeldWidth-1:0] held;
        held = held_q[l];
        if (pop_frees_i && pool_pop_leaf_i == leaf_t'(l)) held = held - 1'b1;
        if (issue && issue_leaf == leaf_t'(l)) held = held + 1'b1;
        held_q[l] <= held;
      end
      shared_used_q <= shared_used_q - HeldWidth'(shared_free) + HeldWidth'(shared_take);
    end
  end

  // The scan of the staged keys loads the favored leaf here, next to its use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      favored_q <= '0;
    end else if (favored_load_i) begin
      favored_q <= favored_next_i;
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
    assign advance[l]     = (issue && issue_leaf == leaf_t'(l) && last_burst[l]) ||
        !cur_valid_q[l] || (cur_run_q[l].lines == '0);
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
        if (issue && issue_leaf == leaf_t'(l)) cur_first_q[l] <= 1'b0;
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
      end else if (issue && issue_leaf == leaf_t'(l)) begin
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

  current_has_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cur_valid_q & ~wants) == '0);

  next_behind_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (nxt_valid_q & ~cur_valid_q) == '0);
`endif

endmodule
