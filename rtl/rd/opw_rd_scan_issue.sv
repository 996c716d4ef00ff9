// =============================================================================
// opw_rd_scan_issue.sv : Scan range join, read items and burst issue
// =============================================================================

module opw_rd_scan_issue
  import opw_pkg::*;
  import opw_rd_pkg::*;
#(
    parameter int unsigned SegCountWidth = 48,
    parameter type         item_t        = opw_rd_pkg::rd_item_t
) (
    input  logic                            clk_i,
    input  logic                            rst_sync_ni,
    input  logic                            flush_i,
    input  logic                            striped_i,
    // whole ranges of a single-stream scan
    input  logic  [             57:0]       seg_beat_i,
    input  logic  [SegCountWidth-1:0]       seg_beats_i,
    input  logic                            seg_push_i,
    output logic                            seg_ready_o,
    // column reads of the read-ahead tile planner
    input  item_t                           stripe_item_i,
    input  logic                            stripe_item_valid_i,
    output logic                            stripe_item_ready_o,
    // column setup
    input  logic  [   MaxColumns-1:0][63:0] col_addr_i,
    input  logic                            column_end_i,
    input  logic  [              2:0]       column_i,
    input  logic  [             63:0]       seg_last_i,
    // bursts to the AR arbiter
    output addr_t                           burst_addr_o,
    output logic  [              4:0]       burst_beats_o,
    output logic  [              3:0]       burst_stream_o,
    output logic                            burst_valid_o,
    input  logic                            burst_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // Open outputs of the library blocks are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // Read items
  // ===========================================================================

  logic [MaxColumns-1:0][57:0] col_end_q;
  logic [MaxColumns-1:0][57:0] cursor_q;

  item_t item;
  logic item_push;
  item_t item_head;
  logic item_head_valid;
  logic item_pop;

  // A range that continues the one before it joins it, up to one burst, so
  // gathered rows in neighbouring lines share a burst. A held range leaves
  // once the next one does not continue it, or after a few idle cycles.
  localparam int unsigned MergeIdle = 8;

  logic                     held_valid_q;
  logic [             57:0] held_beat_q;
  logic [SegCountWidth-1:0] held_count_q;
  logic [              3:0] idle_q;
  logic                     items_ready;
  logic                     seg_take;
  logic                     joins;
  logic                     held_out;

  // Segments are registered on entry. The gather computes its line window and
  // the join compare would otherwise follow it in the same cycle.
  logic                     seg_valid_q;
  logic [             57:0] seg_beat_q;
  logic [SegCountWidth-1:0] seg_beats_q;

  assign seg_take = seg_valid_q && items_ready;
  assign joins = held_valid_q && (seg_beat_q == held_beat_q + 58'(held_count_q)) &&
      (held_count_q + seg_beats_q <= SegCountWidth'(MaxBurstBeats)) &&
      (held_beat_q[57:6] == seg_beat_q[57:6]);
  assign held_out = held_valid_q && items_ready &&
      ((seg_take && !joins) || (!seg_take && 32'(idle_q) >= MergeIdle));

  assign seg_ready_o = (!seg_valid_q || items_ready) && !striped_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_valid_q <= 1'b0;
    end else if (flush_i) begin
      seg_valid_q <= 1'b0;
    end else if (seg_ready_o) begin
      seg_valid_q <= seg_push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_push_i && seg_ready_o) begin
      seg_beat_q  <= seg_beat_i;
      seg_beats_q <= seg_beats_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      idle_q       <= '0;
    end else if (flush_i) begin
      held_valid_q <= 1'b0;
      idle_q       <= '0;
    end else begin
      if (seg_take) held_valid_q <= 1'b1;
      else if (held_out) held_valid_q <= 1'b0;
      if (seg_take) idle_q <= '0;
      else if (held_valid_q && 32'(idle_q) < MergeIdle) idle_q <= idle_q + 4'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_take && joins) begin
      held_count_q <= held_count_q + seg_beats_q;
    end else if (seg_take) begin
      held_beat_q  <= seg_beat_q;
      held_count_q <= seg_beats_q;
    end
  end

  assign item = striped_i ? stripe_item_i : '{
          column_item: 1'b0,
          column: 3'd0,
          beat: held_beat_q,
          count: held_count_q
      };
  assign item_push = striped_i ? stripe_item_valid_i : held_out;
  assign stripe_item_ready_o = items_ready;

  opw_fifo #(
      .T    (item_t),
      .Depth(4)
  ) u_items (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (item),
      .in_valid_i (item_push),
      .in_ready_o (items_ready),
      .out_data_o (item_head),
      .out_valid_o(item_head_valid),
      .out_ready_i(item_pop),
      .count_o    ()
  );

  // ===========================================================================
  // Burst issue: ranges in order, column streams read ahead up to their end
  // ===========================================================================

  logic                     range_active_q;
  logic [             57:0] range_beat_q;
  logic [SegCountWidth-1:0] range_left_q;
  logic [              2:0] issue_column;
  logic [             57:0] cursor;
  logic [             57:0] column_left;
  logic                     column_due;
  logic [              6:0] to_page;
  logic [              4:0] beats;
  logic                     take;

  assign issue_column = item_head.column;
  assign cursor       = cursor_q[issue_column];
  assign column_left  = col_end_q[issue_column] - cursor;
  assign column_due   = item_head_valid && item_head.column_item && (cursor <= item_head.beat);
  assign to_page      = 7'd64 - 7'(item_head.column_item ? cursor[5:0] : range_beat_q[5:0]);

  always_comb begin
    beats = 5'(MaxBurstBeats);
    if (item_head.column_item) begin
      if (column_left < 58'(MaxBurstBeats - 1)) beats = 5'(column_left) + 5'd1;
    end else if (range_left_q < SegCountWidth'(MaxBurstBeats)) begin
      beats = 5'(range_left_q);
    end
    if (7'(beats) > to_page) beats = 5'(to_page);
  end

  assign burst_valid_o = !flush_i && (item_head.column_item ? column_due : range_active_q);
  assign burst_addr_o = {item_head.column_item ? cursor : range_beat_q, 6'd0};
  assign burst_beats_o = beats;
  assign burst_stream_o = item_head.column_item ? {1'b0, issue_column} : 4'(MaxColumns);
  assign take = burst_valid_o && burst_ready_i;

  // A column item leaves once its stream is read through its beat
  assign item_pop = item_head_valid && !flush_i &&
      (item_head.column_item ? !column_due :
                               (take && range_left_q == SegCountWidth'(beats)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_active_q <= 1'b0;
    end else if (flush_i || item_pop) begin
      range_active_q <= 1'b0;
    end else if (item_head_valid && !item_head.column_item && !range_active_q) begin
      range_active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_head_valid && !item_head.column_item && !range_active_q) begin
      range_beat_q <= item_head.beat;
      range_left_q <= item_head.count;
    end else if (take && !item_head.column_item) begin
      range_beat_q <= range_beat_q + 58'(beats);
      range_left_q <= range_left_q - SegCountWidth'(beats);
    end
    if (column_end_i) begin
      col_end_q[column_i] <= 58'((col_addr_i[column_i] + seg_last_i) >> 6);
      cursor_q[column_i]  <= col_addr_i[column_i][63:6];
    end else if (take && item_head.column_item) begin
      cursor_q[issue_column] <= cursor + 58'(beats);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  segment_stage_single_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_valid_q |-> !striped_i);

  burst_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> burst_beats_o != 5'd0 &&
      (7'(burst_addr_o[11:6]) + 7'(burst_beats_o)) <= 7'd64);
`endif

endmodule
