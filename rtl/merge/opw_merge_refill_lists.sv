// =============================================================================
// opw_merge_refill_lists.sv : Free list and leaf chunk lists of the pool
// =============================================================================

module opw_merge_refill_lists
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t    Cfg        = OpwDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Chunks     = 128,
    localparam int unsigned ChunkWidth = $clog2(Chunks)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                flush_i,
    input  spm_line_t                           pool_base_i,
    // issued burst
    input  logic                                issue_i,
    input  leaf_t                               issue_leaf_i,
    input  logic         [                 4:0] issue_beats_i,
    // chunk and list room
    output logic         [ChunkWidth-1:0]       free_head_o,
    output logic                                free_valid_o,
    output logic                                ready_o,
    output logic                                pop_frees_o,
    // landed chunk
    input  logic                                land_i,
    input  logic         [ChunkWidth-1:0]       land_chunk_i,
    // pool lines to the fetch
    output logic         [      Leaves-1:0]     pool_avail_o,
    output spm_line_t    [      Leaves-1:0]     pool_line_o,
    input  logic                                pool_pop_i,
    input  leaf_t                               pool_pop_leaf_i
);

  localparam int unsigned HeldWidth = ChunkWidth + 1;

  typedef logic [ChunkWidth-1:0] chunk_t;

  // ===========================================================================
  // State
  // ===========================================================================

  chunk_t [Leaves-1:0]                head_q;
  chunk_t [Leaves-1:0]                tail_q;
  logic   [Leaves-1:0][HeldWidth-1:0] listed_q;
  logic   [Leaves-1:0][          3:0] head_offset_q;
  logic   [Leaves-1:0][          4:0] head_lines_q;
  logic   [Leaves-1:0]                head_end_q;

  // Each chunk keeps the line count of the chunk that follows it, so that a
  // pop that frees a head chunk loads the new head's count without a second
  // chunk read behind the first
  chunk_t                             chunk_next_q   [Chunks];
  logic   [          4:0]             next_lines_q   [Chunks];
  logic   [   Chunks-1:0]             chunk_landed_q;

  logic                               init_q;
  chunk_t                             init_chunk_q;
  logic                               free_push;
  chunk_t                             free_in;
  chunk_t                             free_head;
  logic                               free_valid;
  logic                               pop_frees;
  chunk_t                             pop_chunk;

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
      .out_ready_i(issue_i),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign free_head_o   = free_head;
  assign free_valid_o  = free_valid;
  assign ready_o       = !init_q;
  assign pop_frees_o   = pop_frees;

  // ===========================================================================
  // Per-leaf chunk lists
  // ===========================================================================

  chunk_t next_head;

  logic [4:0] next_lines;

  // The last line of every head chunk is flagged ahead of the pop
  assign pop_chunk  = head_q[pool_pop_leaf_i];
  assign pop_frees  = pool_pop_i && head_end_q[pool_pop_leaf_i];
  assign next_head  = chunk_next_q[pop_chunk];
  assign next_lines = next_lines_q[pop_chunk];

  for (genvar l = 0; l < Leaves; l++) begin : g_avail
    assign pool_avail_o[l] = (listed_q[l] != '0) && chunk_landed_q[head_q[l]];
    assign pool_line_o[l]  = pool_base_i + spm_line_t'({head_q[l], head_offset_q[l]});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q       <= '0;
      head_offset_q  <= '0;
      head_lines_q   <= '0;
      head_end_q     <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      chunk_landed_q <= '0;
    end else if (flush_i) begin
      listed_q       <= '0;
      head_offset_q  <= '0;
      head_end_q     <= '0;
      chunk_landed_q <= '0;
    end else begin
      for (int l = 0; l < Leaves; l++) begin
        logic took;
        logic popped;
        logic freed;
        logic [HeldWidth-1:0] listed;
        logic [3:0] offset;
        logic [4:0] lines;
        logic       last;
        took   = issue_i && issue_leaf_i == leaf_t'(l);
        popped = pool_pop_i && pool_pop_leaf_i == leaf_t'(l);
        freed  = popped && head_end_q[l];
        listed = listed_q[l];
        offset = head_offset_q[l];
        lines  = head_lines_q[l];
        last   = head_end_q[l];
        if (freed) listed = listed - 1'b1;

        // List head and tail
        if (popped) begin
          offset = freed ? 4'd0 : offset + 4'd1;
          last   = freed ? (next_lines == 5'd1) : (5'(head_offset_q[l]) + 5'd2 == head_lines_q[l]);
          if (freed) head_q[l] <= next_head;
          if (freed) lines = next_lines;
        end
        if (took) begin
          tail_q[l] <= free_head;
          if (listed == '0) head_q[l] <= free_head;
          if (listed == '0) lines = issue_beats_i;
          if (listed == '0) last = (issue_beats_i == 5'd1);
          listed = listed + 1'b1;
        end
        listed_q[l]      <= listed;
        head_offset_q[l] <= offset;
        head_lines_q[l]  <= lines;
        head_end_q[l]    <= last;
      end

      // Landing
      if (land_i) chunk_landed_q[land_chunk_i] <= 1'b1;
      if (issue_i) chunk_landed_q[free_head] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      if (listed_q[issue_leaf_i] != '0 &&
          !(pool_pop_i && pop_frees && pool_pop_leaf_i == issue_leaf_i &&
            listed_q[issue_leaf_i] == HeldWidth'(1))) begin
        chunk_next_q[tail_q[issue_leaf_i]] <= free_head;
        next_lines_q[tail_q[issue_leaf_i]] <= issue_beats_i;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  issue_has_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> free_valid && !init_q);

  // Line counts of the head chunks against those given at issue
  logic [4:0] chunk_lines_q[Chunks];

  always_ff @(posedge clk_i) begin
    if (issue_i) chunk_lines_q[free_head] <= issue_beats_i;
  end

  for (genvar l = 0; l < Leaves; l++) begin : g_check
    head_lines :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        listed_q[l] != '0 |-> head_lines_q[l] == chunk_lines_q[head_q[l]] &&
        head_end_q[l] == (5'(head_offset_q[l]) == head_lines_q[l] - 5'd1));
  end

  pop_is_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pool_pop_i |-> pool_avail_o[pool_pop_leaf_i]);
`endif

endmodule
