// =============================================================================
// opw_filt_eval.sv : One predicate over four rows a cycle
// =============================================================================

module opw_filt_eval
  import opw_pkg::*;
  import opw_filt_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_sync_ni,
    input  logic                           flush_i,
    input  pred_t                          pred_i,
    input  eval_beat_t                     beat_i,
    input  logic                           beat_valid_i,
    output logic                           beat_ready_o,
    output tile_mask_t                     mask_o,
    output logic                           mask_valid_o,
    input  logic                           mask_ready_i,
    input  logic                           row_we_i,
    input  logic       [      InSlots-1:0] row_slots_i,
    input  word_t                          row_wdata_i,
    input  logic                           word_we_i,
    input  logic       [PredWordWidth-1:0] word_waddr_i,
    input  word_t                          word_wdata_i,
    input  logic                           load_re_i,
    input  logic       [PredWordWidth-1:0] load_raddr_i,
    output word_t                          word_rdata_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  typedef logic [FiltLanes-1:0][63:0] lanes_t;

  // ===========================================================================
  // Predicate
  // ===========================================================================

  // The predicate is set by the program load, well before the first beat of
  // the pass, so a registered copy keeps the port off the issue control.
  // Column and table select the beats before they arrive.
  /* verilator lint_off UNUSEDSIGNAL */
  pred_t pred_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pred_q <= '0;
    else pred_q <= pred_i;
  end


  // ===========================================================================
  // Constants
  // ===========================================================================

  // One load word can fill several slots, because a compare keeps a copy of
  // its constant next to every lane comparator
  const_row_t row_q;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < InSlots; slot++) begin
      if (row_we_i && row_slots_i[slot]) row_q[slot] <= row_wdata_i;
    end
  end

  logic                     word_re;
  logic [PredWordWidth-1:0] word_raddr;

  opw_ram_1r1w #(
      .Depth(PredWords),
      .Width(64)
  ) u_word_ram (
      .clk_i  (clk_i),
      .we_i   (word_we_i),
      .waddr_i(word_waddr_i),
      .wdata_i(word_wdata_i),
      .re_i   (load_re_i || word_re),
      .raddr_i(load_re_i ? load_raddr_i : word_raddr),
      .rdata_o(word_rdata_o)
  );

  // ===========================================================================
  // Beat queue
  // ===========================================================================

  queued_beat_t head;
  logic         head_valid;
  logic         head_pop;

  opw_filt_beats u_beats (
      .clk_i       (clk_i),
      .rst_sync_ni (rst_sync_ni),
      .flush_i     (flush_i),
      .beat_i      (beat_i),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .head_o      (head),
      .head_valid_o(head_valid),
      .head_pop_i  (head_pop)
  );

  // ===========================================================================
  // Tile bookkeeping
  // ===========================================================================

  logic                           head_long;
  logic                           is_in;
  logic [                    6:0] rows_q;
  logic [                    6:0] tile_rows;
  logic [$clog2(MaskDepth+1)-1:0] mask_count;
  logic [$clog2(MaskDepth+1)-1:0] tiles_open_q;
  logic                           credit_ok;
  logic                           tile_reserve;
  logic                           mask_push;

  assign head_long = (pred_q.chunks != 4'd1);
  assign is_in     = (pred_q.op == OpIn);
  assign tile_rows = rows_q + head.count;
  assign credit_ok = 32'(mask_count) + 32'(tiles_open_q) < MaskDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q       <= '0;
      tiles_open_q <= '0;
    end else if (flush_i) begin
      rows_q       <= '0;
      tiles_open_q <= '0;
    end else begin
      if (head_pop) rows_q <= head.tile_last ? '0 : tile_rows;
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

  logic   [4:0] group_offset_q;
  logic   [5:0] long_offset;
  logic   [3:0] lane_shift;
  logic         gang_beat;
  word_t        long_window;
  lanes_t       window_lanes;

  // A compare on a long beat that holds one value takes the value whole, from
  // byte 0, so its lanes need no shift. An IN or RANGE needs more constants
  // than a lane has comparators and goes value by value below.
  assign gang_beat  = head_long && !is_in && (pred_q.op != OpRange) && (head.count == 7'd1);
  assign lane_shift = (head_long && !gang_beat) ? long_offset[3:0] : group_offset_q[3:0];

  always_comb begin
    for (int i = 0; i < FiltLanes; i++) begin
      window_lanes[i] = 64'(head.lanes[i] >> (8 * lane_shift));
    end
  end

  assign long_window = window_lanes[long_offset[5:4]];

  // ===========================================================================
  // Issue: four short values, or one long value, a cycle
  // ===========================================================================

  logic [          3:0] group_q;
  logic                 last_group;
  logic                 short_issue;
  logic                 gang_issue;
  logic                 issue;
  logic                 issue_last;
  logic                 empty_beat;
  logic                 long_busy;
  logic [FiltLanes-1:0] issue_lanes;
  logic [          6:0] group_first;
  logic                 long_pop;

  assign group_first = {1'b0, group_q, 2'b00};
  assign last_group = (head.count <= group_first + 7'd4);
  assign empty_beat = head_valid && (head.count == '0);
  assign short_issue = head_valid && !empty_beat && !head_long && !long_busy &&
      (!(last_group && head.tile_last) || credit_ok);

  assign gang_issue = head_valid && gang_beat && !long_busy && (!head.tile_last || credit_ok);

  assign issue = short_issue || gang_issue;
  assign issue_last = gang_beat || last_group;
  assign head_pop = (issue && issue_last) || empty_beat || long_pop;

  always_comb begin
    for (int i = 0; i < FiltLanes; i++) issue_lanes[i] = (group_first + 7'(i) < head.count);
    if (gang_beat) issue_lanes = 4'b0001;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q        <= '0;
      group_offset_q <= '0;
    end else if (flush_i || head_pop) begin
      group_q        <= '0;
      group_offset_q <= '0;
    end else if (short_issue) begin
      group_q        <= group_q + 4'd1;
      group_offset_q <= group_offset_q + 5'(pred_q.width);
    end
  end

  // ===========================================================================
  // Compare stage
  // ===========================================================================

  typedef struct packed {
    logic [FiltLanes-1:0] nulls;
    logic [FiltLanes-1:0] lanes;
    logic [5:0]           base;
    logic                 tile_end;
    logic [6:0]           rows;
    logic                 gang;
  } tag_t;

  typedef struct packed {
    logic found;
    logic lt0;
    logic eq0;
    logic lt1;
    logic eq1;
  } match_t;

  logic   s1_valid_q;
  tag_t   s1_tag_q;
  lanes_t s1_raw_q;
  lanes_t s1_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= issue && !flush_i;
  end

  // Stage data is taken every cycle and used only behind its valid flag,
  // which keeps the issue decision off a wide enable
  always_ff @(posedge clk_i) begin
    s1_raw_q <= window_lanes;
    for (int i = 0; i < FiltLanes; i++) s1_odd_q[i] <= head.lanes[i][64+:64];
    s1_tag_q <= '{
        nulls: 4'(head.nulls >> group_first),
        lanes: issue_lanes,
        base: 6'(rows_q + group_first),
        tile_end: issue_last && head.tile_last,
        rows: tile_rows,
        gang: gang_beat
    };
  end

  // Every lane compares its value with all sixteen slots for IN, because a
  // search that picks slots per lane costs more in selects than the compares
  // it saves. The two ordered compares of lane i read slots 2i and 2i+1, which
  // hold c0 and c1 of a short compare, or chunks 2i and 2i+1 of a long one.
  lanes_t                 s1_value;
  lanes_t                 s1_second;
  match_t [FiltLanes-1:0] s1_match;

  always_comb begin
    for (int i = 0; i < FiltLanes; i++) begin
      word_t first_const;
      word_t second_const;
      s1_value[i] = normalize(s1_raw_q[i], pred_q.kind, pred_q.width);
      s1_second[i] = s1_tag_q.gang ? byte_swap(s1_odd_q[i]) : s1_value[i];
      first_const = byte_swap(row_q[2*i]);
      second_const = byte_swap(row_q[2*i+1]);

      s1_match[i].found = 1'b0;
      for (int slot = 0; slot < InSlots; slot++) begin
        if (5'(slot) < pred_q.count && s1_value[i] == byte_swap(row_q[slot])) begin
          s1_match[i].found = 1'b1;
        end
      end
      s1_match[i].lt0 = s1_value[i] < first_const;
      s1_match[i].eq0 = s1_value[i] == first_const;
      s1_match[i].lt1 = s1_second[i] < second_const;
      s1_match[i].eq1 = s1_second[i] == second_const;
    end
  end

  logic                   s2_valid_q;
  tag_t                   s2_tag_q;
  match_t [FiltLanes-1:0] s2_match_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s2_valid_q <= 1'b0;
    else s2_valid_q <= s1_valid_q && !flush_i;
  end

  always_ff @(posedge clk_i) begin
    s2_tag_q   <= s1_tag_q;
    s2_match_q <= s1_match;
  end

  // ===========================================================================
  // Short and whole-value results
  // ===========================================================================

  logic                 gang_lt;
  logic                 gang_eq;
  logic [FiltLanes-1:0] short_bits;

  // Lane 0 holds the first bytes of a long value. Slots past the last chunk
  // of the constant keep older words, so those chunks count as equal.
  always_comb begin
    gang_lt = 1'b0;
    gang_eq = 1'b1;
    for (int i = FiltLanes - 1; i >= 0; i--) begin
      logic first_lt;
      logic first_eq;
      logic second_lt;
      logic second_eq;
      logic lane_lt;
      logic lane_eq;
      first_lt  = s2_match_q[i].lt0 && (4'(2 * i) < pred_q.chunks);
      first_eq  = s2_match_q[i].eq0 || (4'(2 * i) >= pred_q.chunks);
      second_lt = s2_match_q[i].lt1 && (4'(2 * i + 1) < pred_q.chunks);
      second_eq = s2_match_q[i].eq1 || (4'(2 * i + 1) >= pred_q.chunks);
      lane_lt   = first_lt || (first_eq && second_lt);
      lane_eq   = first_eq && second_eq;
      gang_lt   = lane_lt || (lane_eq && gang_lt);
      gang_eq   = lane_eq && gang_eq;
    end
  end

  always_comb begin
    for (int i = 0; i < FiltLanes; i++) begin
      logic hit;
      if (s2_tag_q.gang) begin
        hit = op_result(pred_q.op, gang_lt, gang_eq, 1'b0, 1'b0);
      end else if (is_in) begin
        hit = s2_match_q[i].found;
      end else begin
        hit = op_result(pred_q.op, s2_match_q[i].lt0, s2_match_q[i].eq0, s2_match_q[i].lt1,
                        s2_match_q[i].eq1);
      end
      short_bits[i] = (hit ^ pred_q.negate) && !s2_tag_q.nulls[i];
    end
  end

  // ===========================================================================
  // Long values: one value and 8 bytes a cycle
  // ===========================================================================

  typedef struct packed {
    logic [3:0] pos;
    logic       found;
    logic       lt0;
    logic       eq0;
    logic       lt1;
    logic       eq1;
  } search_t;

  typedef enum logic [1:0] {
    LIdle,
    LStart,
    LCompare,
    LPop
  } long_state_e;

  long_state_e       long_state_q;
  logic        [2:0] value_q;
  logic        [5:0] value_offset_q;
  logic        [2:0] step_q;
  logic        [3:0] probe_q;
  logic        [2:0] chunk_q;
  logic              outside_q;
  search_t           long_state_s;
  word_t             chunk_value_q;

  logic              long_done;
  logic              long_result;
  logic              long_last;
  logic              long_tile_end;
  logic              long_is_null;
  logic              next_read;
  logic        [3:0] next_probe;
  logic        [2:0] next_chunk;
  logic              long_can_start;
  logic              long_first;
  logic              long_emit;
  logic              starting;
  logic        [2:0] cur_value;
  logic        [5:0] cur_offset;

  // A new beat starts its first value in the cycle it is seen, so the
  // current value comes from the head until the first step
  assign long_busy = (long_state_q != LIdle);
  assign long_first = head_valid && !empty_beat && head_long && !gang_beat && !long_busy &&
      !s1_valid_q && !s2_valid_q;
  assign starting = long_first || (long_state_q == LStart);
  assign cur_value = long_first ? '0 : value_q;
  assign cur_offset = long_first ? '0 : value_offset_q;
  assign long_last = (7'(cur_value) + 7'd1 == head.count);
  assign long_tile_end = long_last && head.tile_last;
  assign long_is_null = head.nulls[6'(cur_value)];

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
    chunk_lt   = byte_swap(chunk_value_q) < byte_swap(word_rdata_o);
    chunk_eq   = (chunk_value_q == word_rdata_o);
    probe_done = outside_q || !chunk_eq || (4'(chunk_q) + 4'd1 == pred_q.chunks);
    probe_lt   = outside_q || chunk_lt;
    probe_eq   = !outside_q && chunk_eq;
    stride     = 4'd8 >> step_q;

    long_next  = long_state_s;
    if (is_in) begin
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
    if (is_in) begin
      if (step_q < 3'd3) begin
        search_more = 1'b1;
        next_probe  = long_next.pos + (4'd4 >> step_q) - 4'd1;
      end else if (step_q == 3'd3 && long_next.pos == 4'd15 && pred_q.count == 5'd16) begin
        search_more = 1'b1;
        next_probe  = 4'd15;
      end
    end else if (pred_q.op == OpRange && step_q == 3'd0) begin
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
        next_probe = is_in ? FirstProbe : 4'd0;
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
        if (is_in) long_result = long_next.found;
        else
          long_result = op_result(
            pred_q.op, long_next.lt0, long_next.eq0, long_next.lt1, long_next.eq1
          );
        long_result = long_result ^ pred_q.negate;
      end
    end
  end

  // The last value of a tile waits for a mask slot before it starts
  assign long_can_start = !(long_last && head.tile_last) || credit_ok;
  assign long_emit      = long_done && (!starting || long_can_start);
  assign long_pop       = (long_state_q == LPop);
  assign word_re        = next_read && (!starting || long_can_start);
  assign word_raddr     = 7'(next_probe) * 7'(pred_q.chunks) + 7'(next_chunk);

  assign long_offset    = cur_offset + {next_chunk, 3'b000};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_state_q   <= LIdle;
      value_q        <= '0;
      value_offset_q <= '0;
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
          if (long_first) begin
            value_q        <= '0;
            value_offset_q <= '0;
            long_state_q   <= LStart;
          end
          long_state_s <= '0;
          step_q       <= '0;
          if (long_can_start && next_read) begin
            long_state_q <= LCompare;
            probe_q      <= next_probe;
            chunk_q      <= '0;
            outside_q    <= is_in && (5'(next_probe) >= pred_q.count);
          end
        end

        LPop: long_state_q <= LIdle;

        default: begin
          if (next_read) begin
            probe_q   <= next_probe;
            chunk_q   <= next_chunk;
            outside_q <= is_in && (5'(next_probe) >= pred_q.count);
            if (probe_done) begin
              step_q       <= step_q + 3'd1;
              long_state_s <= long_next;
            end
          end
        end
      endcase

      // Next value or the next beat
      if (long_emit) begin
        if (!long_last) begin
          value_q        <= cur_value + 3'd1;
          value_offset_q <= cur_offset + 6'(pred_q.width);
          long_state_q   <= LStart;
        end else begin
          long_state_q <= LPop;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_read) begin
      logic [6:0] left;
      left = pred_q.width - {1'b0, next_chunk, 3'b000};
      chunk_value_q <= long_window & low_bytes((left >= 7'd8) ? 4'd8 : left[3:0]);
    end
  end

  // ===========================================================================
  // Results and tile masks
  // ===========================================================================

  logic                 res_valid_q;
  logic [FiltLanes-1:0] res_bits_q;
  logic [          5:0] res_base_q;
  logic                 res_tile_end_q;
  logic [          6:0] res_rows_q;
  logic [ TileRows-1:0] mask_q;
  logic [ TileRows-1:0] mask_next;

  assign tile_reserve = (issue && issue_last && head.tile_last) ||
      (starting && long_can_start && long_last && head.tile_last);

  // The last result of a tile goes to the mask queue with the bits before it
  assign mask_next = mask_q | (TileRows'(res_bits_q) << res_base_q);
  assign mask_push = res_valid_q && res_tile_end_q && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q    <= 1'b0;
      res_tile_end_q <= 1'b0;
      mask_q         <= '0;
    end else if (flush_i) begin
      res_valid_q    <= 1'b0;
      res_tile_end_q <= 1'b0;
      mask_q         <= '0;
    end else begin
      res_valid_q    <= s2_valid_q || long_emit;
      res_tile_end_q <= s2_valid_q ? s2_tag_q.tile_end : (long_emit && long_tile_end);
      if (res_valid_q) mask_q <= res_tile_end_q ? '0 : mask_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      res_bits_q <= short_bits & s2_tag_q.lanes;
      res_base_q <= s2_tag_q.base;
      res_rows_q <= s2_tag_q.rows;
    end else if (long_emit) begin
      res_bits_q <= {3'b000, long_result && !long_is_null};
      res_base_q <= 6'(rows_q + 7'(cur_value));
      res_rows_q <= tile_rows;
    end
  end

  // The reserved slot makes the full flag of the mask queue redundant
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (tile_mask_t),
      .Depth(MaskDepth)
  ) u_mask_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  ('{bits: mask_next, rows: res_rows_q}),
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
      head_valid |-> 32'(rows_q) + 32'(head.count) <= TileRows);

  empty_beat_ends_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_beat |-> rows_q == '0);

  one_path_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s2_valid_q && long_emit));

  predicate_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> pred_q == pred_i);

  group_in_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) short_issue |-> group_offset_q < 5'd16);

  whole_value_from_byte_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gang_issue |-> lane_shift == '0);

  no_load_read_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_re_i && word_re));
`endif

endmodule
