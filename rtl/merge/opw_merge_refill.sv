// =============================================================================
// opw_merge_refill.sv : Staging pool refill from memory for merge passes
// =============================================================================

module opw_merge_refill
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  job_id_t                   job_i,
    input  pasid_t                    pasid_i,
    input  spm_line_t                 pool_base_i,
    input  slot_lanes_t               slot_lanes_i,
    // leaf runs in memory
    input  mem_run_t                  run_i,
    input  leaf_t                     run_leaf_i,
    input  logic                      run_valid_i,
    output logic                      run_ready_o,
    // opw_rd bulk client
    output rd_bulk_req_t              refill_req_o,
    output logic                      refill_req_valid_o,
    input  logic                      refill_req_ready_i,
    input  rd_bulk_rsp_t              refill_rsp_i,
    input  logic                      refill_rsp_valid_i,
    output logic                      refill_rsp_ready_o,
    // pool writes
    output spm_req_t                  spm_req_o,
    output logic                      spm_req_valid_o,
    input  logic                      spm_req_ready_i,
    // pool lines to the fetch
    output logic         [Leaves-1:0] pool_avail_o,
    output spm_line_t    [Leaves-1:0] pool_line_o,
    input  logic                      pool_pop_i,
    input  leaf_t                     pool_pop_leaf_i,
    output logic                      busy_o
);

  localparam int unsigned ChunkLines = 16;  // one 1 KiB burst
  localparam int unsigned Chunks = 128;  // 128 KiB pool
  localparam int unsigned ChunkWidth = $clog2(Chunks);
  localparam int unsigned OwnChunks = 2;  // guaranteed to every leaf
  localparam int unsigned SharedChunks = Chunks - OwnChunks * Leaves;
  localparam int unsigned HeldWidth = ChunkWidth + 1;
  localparam int unsigned InflightDepth = 64;
  localparam int unsigned BeatDepth = 4;

  typedef logic [ChunkWidth-1:0] chunk_t;

  typedef struct packed {
    leaf_t      leaf;
    chunk_t     chunk;
    logic [4:0] beats;
    logic       run_first;
    logic [1:0] first_lane;
  } inflight_t;

  // ===========================================================================
  // State
  // ===========================================================================

  logic         [                 Leaves-1:0]                cur_valid_q;
  mem_run_t     [                 Leaves-1:0]                cur_run_q;
  logic         [                 Leaves-1:0]                cur_first_q;
  logic         [                 Leaves-1:0]                nxt_valid_q;
  mem_run_t     [                 Leaves-1:0]                nxt_run_q;
  logic         [                 Leaves-1:0][HeldWidth-1:0] held_q;
  chunk_t       [                 Leaves-1:0]                head_q;
  chunk_t       [                 Leaves-1:0]                tail_q;
  logic         [                 Leaves-1:0][HeldWidth-1:0] listed_q;
  logic         [                 Leaves-1:0][          3:0] head_offset_q;
  logic         [                 Leaves-1:0][          2:0] rsp_phase_q;
  code_t        [                 Leaves-1:0]                last_key_q;
  logic         [              HeldWidth-1:0]                shared_used_q;

  chunk_t                                                    chunk_next_q   [Chunks];
  logic         [                        4:0]                chunk_lines_q  [Chunks];
  logic         [                 Chunks-1:0]                chunk_landed_q;

  logic                                                      init_q;
  chunk_t                                                    init_chunk_q;
  logic                                                      free_push;
  chunk_t                                                    free_in;
  chunk_t                                                    free_head;
  logic                                                      free_valid;
  logic                                                      free_pop;

  logic         [                 Leaves-1:0]                wants;
  logic         [                 Leaves-1:0]                guaranteed;
  logic                                                      issue;
  leaf_t                                                     issue_leaf;
  leaf_t                                                     last_issue_q;
  logic         [                        4:0]                issue_beats;
  leaf_t                                                     favored_q;
  logic                                                      favored_ok;

  rd_bulk_req_t                                              req_q;
  logic                                                      req_valid_q;
  logic                                                      load_req;

  inflight_t                                                 inflight_in;
  inflight_t                                                 inflight_head;
  logic                                                      inflight_valid;
  logic                                                      inflight_ready;
  logic                                                      inflight_pop;
  logic         [$clog2(InflightDepth+1)-1:0]                inflight_count;
  logic         [                        3:0]                beat_q;

  logic                                                      rsp_ours;
  logic                                                      rsp_write;
  logic                                                      rsp_last_beat;
  logic                                                      pop_frees;
  chunk_t                                                    pop_chunk;

  // ===========================================================================
  // Free chunks
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q       <= 1'b1;
      init_chunk_q <= '0;
    end else if (flush_i) begin
      init_q       <= 1'b1;
      init_chunk_q <= '0;
    end else if (init_q) begin
      init_chunk_q <= init_chunk_q + chunk_t'(1);
      if (init_chunk_q == chunk_t'(Chunks - 1)) init_q <= 1'b0;
    end
  end

  assign free_push = init_q ? !flush_i : pop_frees;
  assign free_in   = init_q ? init_chunk_q : pop_chunk;

  // The free list holds every chunk not in use, so it never fills
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (chunk_t),
      .Depth(Chunks)
  ) u_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (free_in),
      .in_valid_i (free_push),
      .in_ready_o (),
      .out_data_o (free_head),
      .out_valid_o(free_valid),
      .out_ready_i(free_pop),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
    issue = issue && load_req && free_valid && !init_q && inflight_ready &&
        (32'(inflight_count) < InflightDepth - 1);
  end

  assign issue_beats = (cur_run_q[issue_leaf].lines < RunWidth'(ChunkLines)) ?
      cur_run_q[issue_leaf].lines[4:0] : 5'(ChunkLines);
  assign free_pop = issue;

  // Run advance of the issuing leaf, formed once for all leaves
  mem_line_t  issue_next_line;
  run_count_t issue_next_lines;
  logic       issue_last;

  assign issue_next_line  = cur_run_q[issue_leaf].line + mem_line_t'(issue_beats);
  assign issue_next_lines = cur_run_q[issue_leaf].lines - RunWidth'(issue_beats);
  assign issue_last       = (cur_run_q[issue_leaf].lines == RunWidth'(issue_beats));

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

  // Favored leaf: the smallest last staged key, found by a scan of one leaf a
  // cycle. Leaves are scanned in rank order and a later leaf must be strictly
  // smaller, so equal keys favor the leaf that the tree empties first.
  leaf_t scan_leaf_q;
  leaf_t scan_best_q;
  code_t scan_key_q;
  logic  scan_found_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_leaf_q  <= '0;
      scan_best_q  <= '0;
      scan_key_q   <= '0;
      scan_found_q <= 1'b0;
      favored_q    <= '0;
    end else begin
      logic better;
      better = wants[scan_leaf_q] && (!scan_found_q || last_key_q[scan_leaf_q] < scan_key_q);
      scan_leaf_q <= rank_of(rank_of(scan_leaf_q) + leaf_t'(1));
      if (scan_leaf_q == leaf_t'(Leaves - 1)) begin
        favored_q    <= better ? scan_leaf_q : scan_best_q;
        scan_found_q <= 1'b0;
      end else if (better) begin
        scan_best_q  <= scan_leaf_q;
        scan_key_q   <= last_key_q[scan_leaf_q];
        scan_found_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Requests in flight and responses
  // ===========================================================================

  always_comb begin
    inflight_in            = '0;
    inflight_in.leaf       = issue_leaf;
    inflight_in.chunk      = free_head;
    inflight_in.beats      = issue_beats;
    inflight_in.run_first  = cur_first_q[issue_leaf];
    inflight_in.first_lane = cur_run_q[issue_leaf].first_lane;
  end

  opw_fifo #(
      .T    (inflight_t),
      .Depth(InflightDepth)
  ) u_inflight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (inflight_in),
      .in_valid_i (issue),
      .in_ready_o (inflight_ready),
      .out_data_o (inflight_head),
      .out_valid_o(inflight_valid),
      .out_ready_i(inflight_pop),
      .count_o    (inflight_count)
  );

  // Data of another job is left over from a killed pass and is dropped. Beats
  // wait in a short buffer, so a stalled pool write does not stall opw_rd.
  beat_t beat_head;
  logic  beat_valid;
  logic  beat_ready;

  assign rsp_ours = inflight_valid && (refill_rsp_i.job == job_i) && !flush_i;

  // The inflight list bounds the beats, so the buffer count is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (beat_t),
      .Depth(BeatDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (refill_rsp_i.data),
      .in_valid_i (refill_rsp_valid_i && rsp_ours),
      .in_ready_o (beat_ready),
      .out_data_o (beat_head),
      .out_valid_o(beat_valid),
      .out_ready_i(spm_req_ready_i),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rsp_write          = beat_valid;
  assign rsp_last_beat      = (5'(beat_q) == inflight_head.beats - 5'd1);
  assign inflight_pop       = rsp_write && spm_req_ready_i && rsp_last_beat;

  assign refill_rsp_ready_o = rsp_ours ? beat_ready : 1'b1;
  assign spm_req_valid_o    = rsp_write;

  always_comb begin
    spm_req_o       = '0;
    spm_req_o.write = 1'b1;
    spm_req_o.line  = pool_base_i + spm_line_t'({inflight_head.chunk, beat_q});
    spm_req_o.wdata = beat_head;
    spm_req_o.job   = job_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (flush_i) begin
      beat_q <= '0;
    end else if (rsp_write && spm_req_ready_i) begin
      beat_q <= rsp_last_beat ? 4'd0 : beat_q + 4'd1;
    end
  end

  // Last staged key of the leaf: code of the last record start in the beat
  logic [2:0] beat_phase;
  logic [2:0] next_phase;
  logic       beat_has_start;
  logic [1:0] beat_last_start;

  always_comb begin
    logic [2:0] rest;
    rest = '0;
    beat_phase = (inflight_head.run_first && beat_q == '0) ?
        {1'b0, inflight_head.first_lane} : rsp_phase_q[inflight_head.leaf];
    beat_has_start = 1'b0;
    beat_last_start = '0;
    for (int j = 0; j < LanesPerBeat; j++) begin
      if (4'(j) >= {1'b0, beat_phase} && small_mod(
              4'(j) - {1'b0, beat_phase}, slot_lanes_i
          ) == 3'd0) begin
        beat_has_start  = 1'b1;
        beat_last_start = 2'(j);
      end
    end
    if (beat_phase >= 3'd4) begin
      next_phase = beat_phase - 3'd4;
    end else begin
      rest       = small_mod({1'b0, 3'd4 - beat_phase}, slot_lanes_i);
      next_phase = (rest == 3'd0) ? 3'd0 : slot_lanes_i - rest;
    end
  end

  // ===========================================================================
  // Per-leaf chunk lists
  // ===========================================================================

  chunk_t                 next_head;
  logic   [HeldWidth-1:0] issue_held;
  logic                   shared_free;
  logic                   shared_take;

  assign pop_chunk = head_q[pool_pop_leaf_i];
  assign pop_frees = pool_pop_i &&
      (5'(head_offset_q[pool_pop_leaf_i]) == chunk_lines_q[pop_chunk] - 5'd1);
  assign next_head = chunk_next_q[pop_chunk];

  // Shared chunk count. At most one leaf frees and one takes a chunk a cycle,
  // so the count moves by the two terms of those leaves only.
  assign issue_held = held_q[issue_leaf] - HeldWidth'(pop_frees && (pool_pop_leaf_i == issue_leaf));
  assign shared_free = pop_frees && (held_q[pool_pop_leaf_i] > HeldWidth'(OwnChunks));
  assign shared_take = issue && (issue_held >= HeldWidth'(OwnChunks));

  for (genvar l = 0; l < Leaves; l++) begin : g_avail
    assign pool_avail_o[l] = (listed_q[l] != '0) && chunk_landed_q[head_q[l]];
    assign pool_line_o[l]  = pool_base_i + spm_line_t'({head_q[l], head_offset_q[l]});
  end

  assign run_ready_o = !nxt_valid_q[run_leaf_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q    <= '0;
      nxt_valid_q    <= '0;
      cur_first_q    <= '0;
      held_q         <= '0;
      listed_q       <= '0;
      head_offset_q  <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      rsp_phase_q    <= '0;
      last_key_q     <= '0;
      shared_used_q  <= '0;
      chunk_landed_q <= '0;
    end else if (flush_i) begin
      cur_valid_q    <= '0;
      nxt_valid_q    <= '0;
      held_q         <= '0;
      listed_q       <= '0;
      head_offset_q  <= '0;
      shared_used_q  <= '0;
      chunk_landed_q <= '0;
    end else begin
      for (int l = 0; l < Leaves; l++) begin
        logic accept;
        logic took;
        logic popped;
        logic freed;
        logic run_done;
        logic [HeldWidth-1:0] held;
        logic [HeldWidth-1:0] listed;
        accept   = run_valid_i && run_ready_o && run_leaf_i == leaf_t'(l);
        took     = issue && issue_leaf == leaf_t'(l);
        popped   = pool_pop_i && pool_pop_leaf_i == leaf_t'(l);
        freed    = popped && pop_frees;
        run_done = took && issue_last;
        held     = held_q[l];
        listed   = listed_q[l];

        // Runs, with the staged key cleared so that a new run is favored
        if (took) cur_first_q[l] <= 1'b0;
        if (run_done || !cur_valid_q[l] || (cur_run_q[l].lines == '0)) begin
          if (nxt_valid_q[l] || accept) last_key_q[l] <= '0;
          if (nxt_valid_q[l]) begin
            cur_valid_q[l] <= 1'b1;
            cur_first_q[l] <= 1'b1;
            nxt_valid_q[l] <= accept;
          end else begin
            cur_valid_q[l] <= accept;
            cur_first_q[l] <= 1'b1;
          end
        end else if (accept) begin
          nxt_valid_q[l] <= 1'b1;
        end

        // Chunk accounting
        if (freed) begin
          held   = held - 1'b1;
          listed = listed - 1'b1;
        end
        if (took) held = held + 1'b1;
        held_q[l] <= held;

        // List head and tail
        if (popped) begin
          head_offset_q[l] <= freed ? 4'd0 : head_offset_q[l] + 4'd1;
          if (freed) head_q[l] <= next_head;
        end
        if (took) begin
          tail_q[l] <= free_head;
          if (listed == '0) head_q[l] <= free_head;
          listed = listed + 1'b1;
        end
        listed_q[l] <= listed;

      end

      // Landing and staged keys
      if (rsp_write && spm_req_ready_i) begin
        rsp_phase_q[inflight_head.leaf] <= next_phase;
        if (beat_has_start) begin
          last_key_q[inflight_head.leaf] <=
              lane_code(beat_head[32'(beat_last_start)*LaneWidth+:LaneWidth]);
        end
        if (rsp_last_beat) chunk_landed_q[inflight_head.chunk] <= 1'b1;
      end
      if (issue) chunk_landed_q[free_head] <= 1'b0;

      shared_used_q <= shared_used_q - HeldWidth'(shared_free) + HeldWidth'(shared_take);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Leaves; l++) begin
      logic accept;
      logic took;
      logic run_done;
      accept   = run_valid_i && run_ready_o && run_leaf_i == leaf_t'(l);
      took     = issue && issue_leaf == leaf_t'(l);
      run_done = took && issue_last;
      if (run_done || !cur_valid_q[l] || (cur_run_q[l].lines == '0)) begin
        if (nxt_valid_q[l]) begin
          cur_run_q[l] <= nxt_run_q[l];
          if (accept) nxt_run_q[l] <= run_i;
        end else if (accept) begin
          cur_run_q[l] <= run_i;
        end
      end else begin
        if (took) begin
          cur_run_q[l].line  <= issue_next_line;
          cur_run_q[l].lines <= issue_next_lines;
        end
        if (accept) nxt_run_q[l] <= run_i;
      end
    end
    if (issue) begin
      chunk_lines_q[free_head] <= issue_beats;
      if (listed_q[issue_leaf] != '0 &&
          !(pool_pop_i && pop_frees && pool_pop_leaf_i == issue_leaf &&
            listed_q[issue_leaf] == HeldWidth'(1))) begin
        chunk_next_q[tail_q[issue_leaf]] <= free_head;
      end
    end
  end

  assign busy_o = req_valid_q || inflight_valid || init_q;

  // Read errors are reported to the scheduler by opw_rd, and beats are counted here
  logic unused_rsp;
  assign unused_rsp = refill_rsp_i.last ^ refill_rsp_i.error;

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

  issue_has_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> free_valid);

  pop_is_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pool_pop_i |-> pool_avail_o[pool_pop_leaf_i]);
`endif

endmodule
