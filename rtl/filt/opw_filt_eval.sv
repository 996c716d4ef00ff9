// =============================================================================
// opw_filt_eval.sv : Predicate evaluation and tile selection masks
// =============================================================================

module opw_filt_eval
  import opw_pkg::*;
  import opw_filt_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  pred_t      [MaxPredicates-1:0] pred_i,
    input  logic       [MaxPredicates-1:0] present_i,
    input  logic       [              7:0] tree_i,
    input  eval_beat_t                     beat_i,
    input  logic                           beat_valid_i,
    output logic                           beat_ready_o,
    output tile_mask_t                     mask_o,
    output logic                           mask_valid_o,
    input  logic                           mask_ready_i,
    output logic                           row_re_o,
    output logic       [  PredIdWidth-1:0] row_raddr_o,
    input  const_row_t                     row_rdata_i,
    output logic                           word_re_o,
    output logic       [WordAddrWidth-1:0] word_raddr_o,
    input  word_t                          word_rdata_i
);

  localparam int unsigned BeatDepth = 2;

  typedef logic [FiltLanes-1:0][63:0] lanes_t;

  // ===========================================================================
  // Beat queue
  // ===========================================================================

  // Predicate selection of the column is worked out as the beat is queued,
  // which keeps it off the path from the queue head to the value windows
  typedef struct packed {
    eval_beat_t               beat;
    logic [MaxPredicates-1:0] preds;
    logic [2:0]               first;
    logic                     long_value;
    logic [6:0]               width;
  } queued_t;

  queued_t    queued;
  queued_t    head_q;
  eval_beat_t head;
  logic       head_valid;
  logic       head_pop;

  always_comb begin
    queued      = '0;
    queued.beat = beat_i;
    for (int p = MaxPredicates - 1; p >= 0; p--) begin
      if (present_i[p] && pred_i[p].column == beat_i.column) begin
        queued.preds[p]   = 1'b1;
        queued.first      = 3'(p);
        queued.long_value = (pred_i[p].chunks != 4'd1);
        queued.width      = pred_i[p].width;
      end
    end
  end

  assign head = head_q.beat;

  // Open outputs of the library FIFOs are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  opw_fifo #(
      .T    (queued_t),
      .Depth(BeatDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (queued),
      .in_valid_i (beat_valid_i),
      .in_ready_o (beat_ready_o),
      .out_data_o (head_q),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .count_o    ()
  );

  // ===========================================================================
  // Tile bookkeeping
  // ===========================================================================

  logic [         MaxColumns-1:0]      pred_columns;
  logic [      MaxPredicates-1:0]      column_preds;
  logic                                head_long;
  logic [         MaxColumns-1:0][6:0] column_rows_q;
  logic [         MaxColumns-1:0]      column_done_q;
  logic                                beat_ends_tile;
  logic [                    6:0]      head_rows;
  logic [                    6:0]      tile_rows;
  logic [$clog2(MaskDepth+1)-1:0]      mask_count;
  logic [$clog2(MaskDepth+1)-1:0]      tiles_open_q;
  logic                                credit_ok;
  logic                                tile_reserve;
  logic                                mask_push;

  always_comb begin
    pred_columns = '0;
    for (int p = 0; p < MaxPredicates; p++) begin
      if (present_i[p]) pred_columns[pred_i[p].column] = 1'b1;
    end
  end

  assign column_preds = head_q.preds;
  assign head_long = head_q.long_value;
  assign head_rows = column_rows_q[head.column];
  assign tile_rows = head_rows + head.count;
  assign beat_ends_tile = head.scan_last ||
      (head.tile_last && ((pred_columns & ~column_done_q & ~(MaxColumns'(1) << head.column)) == '0));
  assign credit_ok = 32'(mask_count) + 32'(tiles_open_q) < MaskDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_rows_q <= '0;
      column_done_q <= '0;
      tiles_open_q  <= '0;
    end else if (flush_i) begin
      column_rows_q <= '0;
      column_done_q <= '0;
      tiles_open_q  <= '0;
    end else begin
      if (head_pop) begin
        if (beat_ends_tile) begin
          column_rows_q <= '0;
          column_done_q <= '0;
        end else begin
          column_rows_q[head.column] <= tile_rows;
          if (head.tile_last) column_done_q[head.column] <= 1'b1;
        end
      end
      tiles_open_q <= tiles_open_q + $bits(
          tiles_open_q
      )'(tile_reserve) - $bits(
          tiles_open_q
      )'(mask_push);
    end
  end

  // ===========================================================================
  // Value windows
  // ===========================================================================

  logic   [  5:0] window_offset;
  logic   [255:0] window;
  lanes_t         window_lanes;
  logic   [  6:0] width;
  logic   [  2:0] head_pred;

  assign head_pred = head_q.first;
  assign width     = head_q.width;
  assign window    = 256'(head.data >> (8 * window_offset));

  always_comb begin
    for (int i = 0; i < FiltLanes; i++) begin
      window_lanes[i] = window[64*i+:64];
      for (int w = 1; w < 8; w++) begin
        if (width[3:0] == 4'(w)) window_lanes[i] = window[8*i*w+:64];
      end
    end
  end

  // ===========================================================================
  // Short issue: four values and one predicate a cycle
  // ===========================================================================

  logic [              3:0] group_q;
  logic [              5:0] group_offset_q;
  logic [MaxPredicates-1:0] left_q;
  logic                     group_open_q;
  logic [MaxPredicates-1:0] remaining;
  logic [              2:0] issue_pred;
  logic                     last_pred;
  logic                     last_group;
  logic                     short_issue;
  logic                     short_last;
  logic                     empty_beat;
  logic                     long_busy;
  logic [    FiltLanes-1:0] issue_lanes;
  logic [              6:0] group_first;
  logic                     long_pop;

  assign remaining   = group_open_q ? left_q : column_preds;
  assign group_first = {1'b0, group_q, 2'b00};
  assign last_group  = (head.count <= group_first + 7'd4);
  assign empty_beat  = head_valid && (head.count == '0);

  always_comb begin
    issue_pred = '0;
    for (int p = MaxPredicates - 1; p >= 0; p--) if (remaining[p]) issue_pred = 3'(p);
    last_pred = ((remaining & (remaining - 1'b1)) == '0);
    for (int i = 0; i < FiltLanes; i++) issue_lanes[i] = (group_first + 7'(i) < head.count);
  end

  assign short_last = last_pred && last_group;
  assign short_issue = head_valid && !empty_beat && !head_long && !long_busy &&
      (!(short_last && beat_ends_tile) || credit_ok);
  assign head_pop = (short_issue && short_last) || empty_beat || long_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q        <= '0;
      group_offset_q <= '0;
      left_q         <= '0;
      group_open_q   <= 1'b0;
    end else if (flush_i || head_pop) begin
      group_q        <= '0;
      group_offset_q <= '0;
      left_q         <= '0;
      group_open_q   <= 1'b0;
    end else if (short_issue) begin
      if (last_pred) begin
        group_q        <= group_q + 4'd1;
        group_offset_q <= group_offset_q + 6'(width << 2);
        group_open_q   <= 1'b0;
      end else begin
        left_q       <= remaining & ~(MaxPredicates'(1) << issue_pred);
        group_open_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Search pipeline
  // ===========================================================================

  // Stage 1: normalize and compare with slot 7
  logic                   s1_valid_q;
  logic   [          2:0] s1_pred_q;
  lanes_t                 s1_raw_q;
  logic   [FiltLanes-1:0] s1_nulls_q;
  logic   [FiltLanes-1:0] s1_lanes_q;
  logic   [          5:0] s1_base_q;
  logic                   s1_tile_end_q;
  logic   [          6:0] s1_rows_q;

  typedef struct packed {
    logic [2:0]           pred;
    logic [FiltLanes-1:0] nulls;
    logic [FiltLanes-1:0] lanes;
    logic [5:0]           base;
    logic                 tile_end;
    logic [6:0]           rows;
  } tag_t;

  typedef struct packed {
    logic [3:0] pos;
    logic       found;
    logic       lt0;
    logic       eq0;
    logic       lt1;
    logic       eq1;
  } search_t;

  assign row_re_o    = short_issue;
  assign row_raddr_o = issue_pred;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= short_issue && !flush_i;
  end

  // Stage data is taken every cycle and used only behind its valid flag,
  // which keeps the issue decision off a 300-flop enable
  always_ff @(posedge clk_i) begin
    s1_pred_q     <= issue_pred;
    s1_raw_q      <= window_lanes;
    s1_nulls_q    <= 4'(head.nulls >> group_first);
    s1_lanes_q    <= issue_lanes;
    s1_base_q     <= 6'(head_rows + group_first);
    s1_tile_end_q <= short_last && beat_ends_tile;
    s1_rows_q     <= tile_rows;
  end

  // One search step of every lane against the slot its position selects
  // Probes past the end of an IN list read as above every value
  function automatic search_t step(search_t state, word_t value, word_t constant, logic [3:0] probe,
                                   logic [3:0] stride, logic [4:0] count, logic is_in, logic keep);
    search_t result;
    logic    lt;
    logic    eq;
    logic    in_list;
    result  = state;
    in_list = !is_in || (5'(probe) < count);
    lt      = !in_list || (value < byte_swap(constant));
    eq      = in_list && (value == byte_swap(constant));
    if (is_in && !lt && !eq) result.pos = state.pos + stride;
    if (eq) result.found = 1'b1;
    if (keep) begin
      result.lt1 = lt;
      result.eq1 = eq;
    end
    return result;
  endfunction

  lanes_t                   s1_value;
  search_t  [FiltLanes-1:0] s1_next;

  logic     [          2:0] s1_kind;
  logic     [          6:0] s1_width;
  logic     [          4:0] s1_count;
  pred_op_e                 s1_op;

  assign s1_kind  = pred_i[s1_pred_q].kind;
  assign s1_width = pred_i[s1_pred_q].width;
  assign s1_count = pred_i[s1_pred_q].count;
  assign s1_op    = pred_i[s1_pred_q].op;

  always_comb begin
    for (int i = 0; i < FiltLanes; i++) begin
      s1_value[i] = normalize(s1_raw_q[i], s1_kind, s1_width);
      s1_next[i] = step('0, s1_value[i], row_rdata_i[FirstProbe], FirstProbe, 4'd8, s1_count,
                        s1_op == OpIn, 1'b1);
      s1_next[i].lt0 = s1_next[i].lt1;
      s1_next[i].eq0 = s1_next[i].eq1;
    end
  end

  // Stages 2 to 4 carry the slots that their steps still need
  logic                       s2_valid_q;
  tag_t                       s2_tag_q;
  lanes_t                     s2_value_q;
  search_t    [FiltLanes-1:0] s2_state_q;
  const_row_t                 s2_row_q;
  logic                       s3_valid_q;
  tag_t                       s3_tag_q;
  lanes_t                     s3_value_q;
  search_t    [FiltLanes-1:0] s3_state_q;
  const_row_t                 s3_row_q;
  logic                       s4_valid_q;
  tag_t                       s4_tag_q;
  lanes_t                     s4_value_q;
  search_t    [FiltLanes-1:0] s4_state_q;
  const_row_t                 s4_row_q;
  search_t    [FiltLanes-1:0] s2_next;
  search_t    [FiltLanes-1:0] s3_next;
  search_t    [FiltLanes-1:0] s4_next;
  logic       [          4:0] s2_count;
  logic                       s2_in;
  logic       [          4:0] s3_count;
  logic                       s3_in;
  logic       [          4:0] s4_count;
  pred_op_e                   s4_op;
  logic                       s4_negate;

  assign s2_count  = pred_i[s2_tag_q.pred].count;
  assign s2_in     = (pred_i[s2_tag_q.pred].op == OpIn);
  assign s3_count  = pred_i[s3_tag_q.pred].count;
  assign s3_in     = (pred_i[s3_tag_q.pred].op == OpIn);
  assign s4_count  = pred_i[s4_tag_q.pred].count;
  assign s4_op     = pred_i[s4_tag_q.pred].op;
  assign s4_negate = pred_i[s4_tag_q.pred].negate;

  always_comb begin
    for (int i = 0; i < FiltLanes; i++) begin
      logic [3:0] probe2;
      logic [3:0] probe3;
      logic [3:0] probe4;
      // Positions are multiples of 8, 4 and 2 at these steps, so each picks
      // among 2, 4 and 8 slots
      probe2 = {s2_state_q[i].pos[3], 3'b011};
      probe3 = {s3_state_q[i].pos[3:2], 2'b01};
      probe4 = {s4_state_q[i].pos[3:1], 1'b0};
      s2_next[i] = step(
        s2_state_q[i],
        s2_value_q[i],
        s2_state_q[i].pos[3] ? s2_row_q[11] : s2_row_q[3],
        probe2,
        4'd4,
        s2_count,
        s2_in,
        1'b1
      );
      s3_next[i] = step(
        s3_state_q[i],
        s3_value_q[i],
        s3_row_q[4*s3_state_q[i].pos[3:2]+1],
        probe3,
        4'd2,
        s3_count,
        s3_in,
        1'b0
      );
      s4_next[i] = step(
        s4_state_q[i],
        s4_value_q[i],
        s4_row_q[2*s4_state_q[i].pos[3:1]],
        probe4,
        4'd1,
        s4_count,
        s4_op == OpIn,
        1'b0
      );

      // Slot 15 is never probed, so a full list compares it on its own
      if (s4_count == 5'd16 && s4_value_q[i] == byte_swap(s4_row_q[15])) begin
        s4_next[i].found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !flush_i;
      s3_valid_q <= s2_valid_q && !flush_i;
      s4_valid_q <= s3_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_tag_q <= '{
        pred: s1_pred_q,
        nulls: s1_nulls_q,
        lanes: s1_lanes_q,
        base: s1_base_q,
        tile_end: s1_tile_end_q,
        rows: s1_rows_q
    };
    s2_value_q <= s1_value;
    s2_state_q <= s1_next;
    s2_row_q <= row_rdata_i;
    s3_tag_q <= s2_tag_q;
    s3_value_q <= s2_value_q;
    s3_state_q <= s2_next;
    s4_tag_q <= s3_tag_q;
    s4_value_q <= s3_value_q;
    s4_state_q <= s3_next;
    for (int k = 0; k < InSlots; k++) begin
      if (k != int'(FirstProbe)) s3_row_q[k] <= s2_row_q[k];
      if (k % 2 == 0 || k == InSlots - 1) s4_row_q[k] <= s3_row_q[k];
    end
  end

  logic [FiltLanes-1:0] short_bits;

  always_comb begin
    for (int i = 0; i < FiltLanes; i++) begin
      logic hit;
      if (s4_op == OpIn) hit = s4_next[i].found;
      else begin
        hit = op_result(s4_op, s4_state_q[i].lt0, s4_state_q[i].eq0, s4_state_q[i].lt1,
                        s4_state_q[i].eq1);
      end
      short_bits[i] = (hit ^ s4_negate) && !s4_tag_q.nulls[i];
    end
  end

  // ===========================================================================
  // Long values: one value, one predicate and 8 bytes a cycle
  // ===========================================================================

  typedef enum logic [1:0] {
    LIdle,
    LStart,
    LCompare
  } long_state_e;

  long_state_e                     long_state_q;
  logic        [              2:0] value_q;
  logic        [              5:0] value_offset_q;
  logic        [MaxPredicates-1:0] long_left_q;
  logic        [              2:0] long_pred_q;
  logic        [              2:0] step_q;
  logic        [              3:0] probe_q;
  logic        [              2:0] chunk_q;
  logic                            outside_q;
  search_t                         long_state_s;
  word_t                           chunk_value_q;

  logic                            long_done;
  logic                            long_result;
  logic                            long_last;
  logic                            long_tile_end;
  logic        [MaxPredicates-1:0] long_remaining;
  logic        [              2:0] long_next_pred;
  logic                            long_is_null;
  logic                            next_read;
  logic        [              3:0] next_probe;
  logic        [              2:0] next_chunk;
  pred_op_e                        long_op;
  logic        [              4:0] long_count;
  logic        [              6:0] long_width;
  logic        [              3:0] long_chunks;
  logic                            long_negate;
  logic                            long_can_start;
  logic                            long_first;
  logic                            long_emit;

  // A new beat starts its first value in the cycle it is seen, so the
  // current value and predicate come from the head until the first step
  logic                            fresh;
  logic                            starting;
  logic        [              2:0] cur_pred;
  logic        [MaxPredicates-1:0] cur_left;
  logic        [              2:0] cur_value;
  logic        [              5:0] cur_offset;

  assign long_busy = (long_state_q != LIdle);
  assign long_first     = head_valid && !empty_beat && head_long && !long_busy &&
      !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q;
  assign fresh = long_first;
  assign starting = fresh || (long_state_q == LStart);
  assign cur_pred = fresh ? head_pred : long_pred_q;
  assign cur_left = fresh ? column_preds : long_left_q;
  assign cur_value = fresh ? '0 : value_q;
  assign cur_offset = fresh ? '0 : value_offset_q;
  assign long_op = pred_i[cur_pred].op;
  assign long_count = pred_i[cur_pred].count;
  assign long_width = pred_i[cur_pred].width;
  assign long_chunks = pred_i[cur_pred].chunks;
  assign long_negate = pred_i[cur_pred].negate;
  assign long_remaining = cur_left & ~(MaxPredicates'(1) << cur_pred);
  assign long_last = (long_remaining == '0) && (7'(cur_value) + 7'd1 == head.count);
  assign long_tile_end = long_last && beat_ends_tile;
  assign long_is_null = head.nulls[6'(cur_value)];

  always_comb begin
    long_next_pred = '0;
    for (int p = MaxPredicates - 1; p >= 0; p--) if (long_remaining[p]) long_next_pred = 3'(p);
  end

  // Chunk compare and the next probe
  logic          chunk_lt;
  logic          chunk_eq;
  logic          probe_lt;
  logic          probe_eq;
  logic          probe_done;
  search_t       long_next;
  logic    [3:0] stride;
  logic          search_more;

  always_comb begin
    chunk_lt   = byte_swap(chunk_value_q) < byte_swap(word_rdata_i);
    chunk_eq   = (chunk_value_q == word_rdata_i);
    probe_done = outside_q || !chunk_eq || (4'(chunk_q) + 4'd1 == long_chunks);
    probe_lt   = outside_q || chunk_lt;
    probe_eq   = !outside_q && chunk_eq;
    stride     = 4'd8 >> step_q;

    long_next  = long_state_s;
    if (long_op == OpIn) begin
      if (!probe_lt && !probe_eq && step_q < 3'd4) long_next.pos = long_state_s.pos + stride;
      if (probe_eq) long_next.found = 1'b1;
    end else if (step_q == 3'd0) begin
      long_next.lt0 = probe_lt;
      long_next.eq0 = probe_eq;
    end else begin
      long_next.lt1 = probe_lt;
      long_next.eq1 = probe_eq;
    end

    search_more = 1'b0;
    next_probe  = probe_q;
    if (long_op == OpIn) begin
      if (step_q < 3'd3) begin
        search_more = 1'b1;
        next_probe  = long_next.pos + (4'd4 >> step_q) - 4'd1;
      end else if (step_q == 3'd3 && long_next.pos == 4'd15 && long_count == 5'd16) begin
        search_more = 1'b1;
        next_probe  = 4'd15;
      end
    end else if (long_op == OpRange && step_q == 3'd0) begin
      search_more = 1'b1;
      next_probe  = 4'd1;
    end

    long_done   = 1'b0;
    long_result = 1'b0;
    next_read   = 1'b0;
    next_chunk  = '0;
    if (starting) begin
      if (long_is_null) begin
        long_done = 1'b1;
      end else begin
        next_read  = 1'b1;
        next_probe = (long_op == OpIn) ? FirstProbe : 4'd0;
      end
    end else if (long_state_q == LCompare) begin
      if (!probe_done) begin
        next_read  = 1'b1;
        next_probe = probe_q;
        next_chunk = chunk_q + 3'd1;
      end else if (search_more) begin
        next_read = 1'b1;
      end else begin
        long_done = 1'b1;
        if (long_op == OpIn) long_result = long_next.found;
        else
          long_result = op_result(
            long_op, long_next.lt0, long_next.eq0, long_next.lt1, long_next.eq1
          );
        long_result = long_result ^ long_negate;
      end
    end
  end

  assign word_re_o      = next_read;
  assign word_raddr_o   = {cur_pred, 7'(next_probe) * 7'(long_chunks) + 7'(next_chunk)};
  assign long_pop       = long_emit && long_last;

  // The last value of a tile waits for a mask slot before it starts
  assign long_can_start = !(long_last && beat_ends_tile) || credit_ok;

  always_comb begin
    window_offset = group_offset_q;
    if (head_long) window_offset = cur_offset + {next_chunk, 3'b000};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_state_q   <= LIdle;
      value_q        <= '0;
      value_offset_q <= '0;
      long_left_q    <= '0;
      long_pred_q    <= '0;
      step_q         <= '0;
      probe_q        <= '0;
      chunk_q        <= '0;
      outside_q      <= 1'b0;
      long_state_s   <= '0;
    end else if (flush_i) begin
      long_state_q <= LIdle;
      value_q      <= '0;
    end else begin
      unique case (long_state_q)
        LIdle, LStart: begin
          if (fresh) begin
            value_q        <= '0;
            value_offset_q <= '0;
            long_left_q    <= column_preds;
            long_pred_q    <= head_pred;
            long_state_q   <= LStart;
          end
          long_state_s <= '0;
          step_q       <= '0;
          if (long_can_start) begin
            if (next_read) begin
              long_state_q <= LCompare;
              probe_q      <= next_probe;
              chunk_q      <= '0;
              outside_q    <= (long_op == OpIn) && (5'(next_probe) >= long_count);
            end
          end
        end

        default: begin
          if (next_read) begin
            probe_q   <= next_probe;
            chunk_q   <= next_chunk;
            outside_q <= (long_op == OpIn) && (5'(next_probe) >= long_count);
            if (probe_done) begin
              step_q       <= step_q + 3'd1;
              long_state_s <= long_next;
            end
          end
        end
      endcase

      // Next predicate, next value or the next beat
      if (long_done && (!starting || long_can_start)) begin
        if (long_remaining != '0) begin
          long_left_q  <= long_remaining;
          long_pred_q  <= long_next_pred;
          long_state_q <= LStart;
        end else if (!long_last) begin
          long_left_q    <= column_preds;
          long_pred_q    <= head_pred;
          value_q        <= cur_value + 3'd1;
          value_offset_q <= cur_offset + 6'(width);
          long_state_q   <= LStart;
        end else begin
          long_state_q <= LIdle;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_read) begin
      logic [6:0] left;
      left = long_width - {1'b0, next_chunk, 3'b000};
      chunk_value_q <= window_lanes[0] & low_bytes((left >= 7'd8) ? 4'd8 : left[3:0]);
    end
  end

  // ===========================================================================
  // Results and tile masks
  // ===========================================================================

  logic                                   res_valid_q;
  logic [              2:0]               res_pred_q;
  logic [    FiltLanes-1:0]               res_bits_q;
  logic [              5:0]               res_base_q;
  logic                                   res_tile_end_q;
  logic [              6:0]               res_rows_q;
  logic [MaxPredicates-1:0][TileRows-1:0] pred_mask_q;
  logic                                   complete_q;
  logic [              6:0]               complete_rows_q;

  assign long_emit = long_done && (!starting || long_can_start);
  assign tile_reserve = (short_issue && short_last && beat_ends_tile) ||
      (starting && long_can_start && long_last && beat_ends_tile);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q     <= 1'b0;
      res_tile_end_q  <= 1'b0;
      complete_q      <= 1'b0;
      complete_rows_q <= '0;
      pred_mask_q     <= '0;
    end else if (flush_i) begin
      res_valid_q    <= 1'b0;
      res_tile_end_q <= 1'b0;
      complete_q     <= 1'b0;
      pred_mask_q    <= '0;
    end else begin
      res_valid_q    <= s4_valid_q || long_emit;
      res_tile_end_q <= s4_valid_q ? s4_tag_q.tile_end : (long_emit && long_tile_end);
      complete_q     <= res_valid_q && res_tile_end_q;
      if (res_valid_q && res_tile_end_q) complete_rows_q <= res_rows_q;

      if (complete_q) pred_mask_q <= '0;
      if (res_valid_q) begin
        if (complete_q) pred_mask_q[res_pred_q] <= TileRows'(res_bits_q) << res_base_q;
        else
          pred_mask_q[res_pred_q] <= pred_mask_q[res_pred_q] |
            (TileRows'(res_bits_q) << res_base_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      res_pred_q <= s4_tag_q.pred;
      res_bits_q <= short_bits & s4_tag_q.lanes;
      res_base_q <= s4_tag_q.base;
      res_rows_q <= s4_tag_q.rows;
    end else if (long_emit) begin
      res_pred_q <= cur_pred;
      res_bits_q <= {3'b000, long_result && !long_is_null};
      res_base_q <= 6'(head_rows + 7'(cur_value));
      res_rows_q <= tile_rows;
    end
  end

  // AND/OR tree over the 64 rows of the tile, absent inputs passed through
  typedef struct packed {
    logic [TileRows-1:0] rows;
    logic                absent;
  } node_t;

  function automatic node_t combine(node_t a, node_t b, logic is_or);
    node_t result;
    result.absent = a.absent && b.absent;
    if (a.absent) result.rows = b.rows;
    else if (b.absent) result.rows = a.rows;
    else if (is_or) result.rows = a.rows | b.rows;
    else result.rows = a.rows & b.rows;
    return result;
  endfunction

  node_t [MaxPredicates-1:0] leaf;
  node_t [              3:0] level1;
  node_t [              1:0] level2;
  node_t                     root;

  always_comb begin
    for (int p = 0; p < MaxPredicates; p++)
    leaf[p] = '{rows: pred_mask_q[p], absent: !present_i[p]};
    for (int n = 0; n < 4; n++) level1[n] = combine(leaf[2*n], leaf[2*n+1], tree_i[n]);
    for (int n = 0; n < 2; n++) level2[n] = combine(level1[2*n], level1[2*n+1], tree_i[4+n]);
    root = combine(level2[0], level2[1], tree_i[6]);
  end

  tile_mask_t push_mask;

  assign mask_push = complete_q && !flush_i;
  assign push_mask = '{bits: root.absent ? '1 : root.rows, rows: complete_rows_q};

  opw_fifo #(
      .T    (tile_mask_t),
      .Depth(MaskDepth)
  ) u_mask_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (push_mask),
      .in_valid_i (mask_push),
      .in_ready_o (),
      .out_data_o (mask_o),
      .out_valid_o(mask_valid_o),
      .out_ready_i(mask_ready_i),
      .count_o    (mask_count)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  mask_slot_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(mask_count) + 32'(tiles_open_q) <= MaskDepth);

  tile_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid |-> 32'(head_rows) + 32'(head.count) <= TileRows);

  empty_beat_ends_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      empty_beat && beat_ends_tile |-> (column_rows_q == '0));

  one_path_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s4_valid_q && long_emit));
`endif

endmodule
