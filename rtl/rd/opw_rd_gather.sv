// =============================================================================
// opw_rd_gather.sv : Row-ID prefetch, gather addresses and chunks
// =============================================================================

module opw_rd_gather
  import opw_pkg::*;
#(
    parameter int unsigned PopWidth = 17,
    parameter type         chunk_t  = opw_rd_pkg::rd_chunk_t
) (
    input  logic                    clk_i,
    input  logic                    rst_sync_ni,
    input  logic                    flush_i,
    input  logic                    dead_i,
    // row-ID list of the scan, prefetched ahead of the tiles
    input  logic                    begin_i,
    input  addr_t                   list_i,
    input  logic   [          60:0] row_start_i,
    input  logic   [          60:0] row_count_i,
    output addr_t                   list_addr_o,
    output logic   [           4:0] list_beats_o,
    output logic                    list_valid_o,
    input  logic                    list_ready_i,
    input  beat_t                   list_data_i,
    input  logic                    list_data_valid_i,
    input  logic                    tile_done_i,
    output logic                    tile_ready_o,
    // column of the tile
    input  logic                    column_start_i,
    input  logic                    null_active_i,
    input  logic                    null_done_i,
    input  logic                    value_active_i,
    input  logic   [           6:0] n_i,
    input  logic   [           6:0] rem_i,
    input  logic   [           5:0] j_i,
    input  logic   [           5:0] pos_i,
    input  logic   [           5:0] ob_first_i,
    input  logic   [          63:0] tile_row_i,
    input  logic   [           6:0] width_i,
    input  addr_t                   base_i,
    input  addr_t                   bitmap_i,
    input  logic   [           6:0] vpb_i,
    input  logic                    nulls_i,
    input  logic   [ColIdWidth-1:0] column_i,
    input  logic                    last_tile_i,
    input  logic                    last_column_i,
    // multiplier
    output logic                    mul_start_o,
    output logic   [          63:0] mul_a_o,
    input  logic   [          63:0] product_i,
    // segment and chunk queues
    input  logic                    both_ready_i,
    input  logic                    chunk_ready_i,
    output logic   [          57:0] read_beat_o,
    output logic   [           1:0] read_lines_o,
    output chunk_t                  value_chunk_o,
    output logic                    value_push_o,
    output logic                    row_push_o,
    output logic                    last_row_o,
    output logic                    null_valid_o,
    output logic   [          57:0] null_beat_o,
    output chunk_t                  null_chunk_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam logic [1:0] KindValue = 2'd0;
  localparam logic [1:0] KindNullBit = 2'd2;

  // Row addresses are computed this many rows ahead of the push, one a cycle
  localparam int unsigned GatherAhead = 8;

  // The row-ID ring holds eight tiles of list beats, enough to cover the read
  // latency at one row a cycle
  localparam int unsigned RingBeats = 64;
  localparam int unsigned RingWidth = $clog2(RingBeats);
  localparam int unsigned TileBeats = 8;
  localparam int unsigned IdDepth = 4;

  // The FIFO counts and readies are covered by the room checks
  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // List prefetch
  // ===========================================================================

  typedef enum logic [1:0] {
    LIdle,
    LFirst,
    LSize,
    LRun
  } list_state_e;

  list_state_e        list_state_q;
  addr_t              list_first_q;
  logic        [63:0] list_end_q;
  logic        [57:0] issue_beat_q;
  logic        [57:0] issue_left_q;
  logic        [ 7:0] issued_q;
  logic        [ 7:0] written_q;
  logic        [ 7:0] freed_q;
  logic        [ 7:0] tile_beat_q;
  logic        [ 2:0] lane0_q;
  logic        [ 6:0] to_page;
  logic        [ 4:0] beats;
  logic        [ 7:0] room;
  logic               list_take;

  assign to_page = 7'd64 - 7'(issue_beat_q[5:0]);
  assign room    = 8'(RingBeats) - (issued_q - freed_q);

  always_comb begin
    beats = 5'(MaxBurstBeats);
    if (issue_left_q < 58'(MaxBurstBeats)) beats = 5'(issue_left_q);
    if (7'(beats) > to_page) beats = 5'(to_page);
  end

  assign list_addr_o = {issue_beat_q, 6'd0};
  assign list_beats_o = beats;
  assign list_valid_o = (list_state_q == LRun) && (issue_left_q != '0) && !flush_i &&
      (room >= 8'(MaxBurstBeats));
  assign list_take = list_valid_o && list_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_state_q <= LIdle;
      issued_q     <= '0;
      written_q    <= '0;
      freed_q      <= '0;
      tile_beat_q  <= '0;
    end else if (flush_i) begin
      list_state_q <= LIdle;
      issued_q     <= '0;
      written_q    <= '0;
      freed_q      <= '0;
      tile_beat_q  <= '0;
    end else begin
      case (list_state_q)
        LFirst:  list_state_q <= LSize;
        LSize:   list_state_q <= LRun;
        default: ;
      endcase
      if (begin_i) begin
        list_state_q <= LFirst;
        issued_q     <= '0;
        written_q    <= '0;
        freed_q      <= '0;
        tile_beat_q  <= '0;
      end
      if (list_take) issued_q <= issued_q + 8'(beats);
      if (list_data_valid_i) written_q <= written_q + 8'd1;
      if (tile_done_i) begin
        freed_q     <= freed_q + 8'(TileBeats);
        tile_beat_q <= tile_beat_q + 8'(TileBeats);
      end
    end
  end

  // The list start and end are formed over two cycles after the command
  always_ff @(posedge clk_i) begin
    if (begin_i) begin
      list_first_q <= list_i + {row_start_i, 3'd0};
      list_end_q   <= {row_count_i, 3'd0} - 64'd1;
    end
    if (list_state_q == LFirst) begin
      list_end_q   <= list_first_q + list_end_q;
      issue_beat_q <= list_first_q[63:6];
      lane0_q      <= list_first_q[5:3];
    end
    if (list_state_q == LSize) issue_left_q <= list_end_q[63:6] - issue_beat_q + 58'd1;
    if (list_take) begin
      issue_beat_q <= issue_beat_q + 58'(beats);
      issue_left_q <= issue_left_q - 58'(beats);
    end
  end

  // ===========================================================================
  // Row-ID ring
  // ===========================================================================

  logic  [          3:0] tile_span;
  logic  [          7:0] tile_need;
  logic  [          6:0] id_row_q;
  logic  [          1:0] id_pending_q;
  logic  [          2:0] id_count;
  logic                  id_restart;
  logic                  id_read;
  logic  [          9:0] id_offset;
  logic  [RingWidth-1:0] id_entry;
  logic  [          2:0] id_lane_q;
  logic                  id_data_valid_q;
  beat_t                 id_beat;
  logic  [         63:0] id_head;
  logic                  id_head_valid;
  logic                  id_pop;

  // Beats of the current tile, counted past the ones already freed
  assign tile_span = 4'((10'(lane0_q) + 10'(n_i) - 10'd1) >> 3) + 4'd1;
  assign tile_need = tile_beat_q + 8'(tile_span);
  assign tile_ready_o = (list_state_q == LRun) && ((written_q - tile_need) < 8'd128);

  assign id_restart = column_start_i || null_done_i;
  assign id_offset = 10'(lane0_q) + 10'(id_row_q);
  assign id_entry = RingWidth'(tile_beat_q + 8'(id_offset >> 3));
  assign id_read = tile_ready_o && !id_restart && (id_row_q < n_i) &&
      (32'(id_count) + 32'(id_pending_q) < IdDepth);

  opw_ram_1r1w #(
      .Depth(RingBeats),
      .Width(AxiDataWidth)
  ) u_ring (
      .clk_i  (clk_i),
      .we_i   (list_data_valid_i && !flush_i),
      .waddr_i(RingWidth'(written_q)),
      .wdata_i(list_data_i),
      .re_i   (id_read),
      .raddr_i(id_entry),
      .rdata_o(id_beat)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_row_q        <= '0;
      id_pending_q    <= '0;
      id_data_valid_q <= 1'b0;
    end else if (flush_i || id_restart) begin
      id_row_q        <= '0;
      id_pending_q    <= '0;
      id_data_valid_q <= 1'b0;
    end else begin
      id_data_valid_q <= id_read;
      id_pending_q    <= id_pending_q + 2'(id_read) - 2'(id_data_valid_q);
      if (id_read) id_row_q <= id_row_q + 7'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (id_read) id_lane_q <= id_offset[2:0];
  end

  opw_fifo #(
      .T    (logic [63:0]),
      .Depth(IdDepth)
  ) u_ids (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || id_restart),
      .in_data_i  (id_beat[64*id_lane_q+:64]),
      .in_valid_i (id_data_valid_q),
      .in_ready_o (),
      .out_data_o (id_head),
      .out_valid_o(id_head_valid),
      .out_ready_i(id_pop),
      .count_o    (id_count)
  );

  // ===========================================================================
  // Null bits
  // ===========================================================================

  logic [63:0] null_byte;

  assign null_byte    = bitmap_i + (id_head >> 3);
  assign null_beat_o  = null_byte[63:6];
  assign null_valid_o = id_head_valid;

  always_comb begin
    null_chunk_o        = '0;
    null_chunk_o.kind   = KindNullBit;
    null_chunk_o.offset = null_byte[5:0];
    null_chunk_o.len    = 7'd1;
    null_chunk_o.pop    = PopWidth'(1);
    null_chunk_o.bitsel = id_head[2:0];
    null_chunk_o.index  = rem_i[5:0];
    null_chunk_o.clear  = (rem_i == 7'd0);
  end

  // ===========================================================================
  // Row addresses
  // ===========================================================================

  typedef struct packed {
    logic        span2;
    logic [63:0] addr;
  } gather_row_t;

  logic        [ 2:0] issue_pipe_q;
  logic               gather_issue;
  logic        [63:0] row_addr;
  gather_row_t        row_entry;
  gather_row_t        gather_row;
  logic        [63:0] gather_addr;
  logic               gather_addr_valid;
  logic        [ 3:0] gather_queued;
  logic               row_push;

  // The product of a start appears three cycles later, when issue_pipe_q[2] is set
  assign gather_issue = value_active_i && !dead_i && id_head_valid &&
      (32'(gather_queued) + 32'(issue_pipe_q[0]) + 32'(issue_pipe_q[1]) +
       32'(issue_pipe_q[2]) < GatherAhead);
  assign mul_start_o = gather_issue;
  assign mul_a_o = id_head;
  assign id_pop = gather_issue || (null_active_i && id_head_valid && both_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_pipe_q <= '0;
    end else begin
      issue_pipe_q <= flush_i ? 3'd0 : {issue_pipe_q[1:0], gather_issue};
    end
  end

  // The second-line flag is formed on entry, so that the column width does not
  // reach the chunk outputs from the port
  assign row_addr        = base_i + product_i;
  assign row_entry.addr  = row_addr;
  assign row_entry.span2 = (7'(row_addr[5:0]) + width_i) > 7'd64;
  assign gather_addr     = gather_row.addr;

  opw_fifo #(
      .T    (gather_row_t),
      .Depth(GatherAhead)
  ) u_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (row_entry),
      .in_valid_i (issue_pipe_q[2]),
      .in_ready_o (),
      .out_data_o (gather_row),
      .out_valid_o(gather_addr_valid),
      .out_ready_i(row_push),
      .count_o    (gather_queued)
  );

  // ===========================================================================
  // Line reuse
  // ===========================================================================

  // The lines of the previous row stay in the extract window, so a row that
  // starts in one of them drops only the lines before it and reads only the
  // lines after them. The last row of a column empties the window.
  logic          held_valid_q;
  logic   [57:0] held_first_q;
  logic   [57:0] held_last_q;
  logic          dropped_q;
  logic          span2;
  logic          window_two;
  logic          last_row;
  logic   [57:0] row_first;
  logic   [57:0] row_last;
  logic   [57:0] window_last;
  logic          row_in_held;
  logic   [ 1:0] drop_lines;
  logic   [57:0] read_first;
  logic   [ 1:0] read_lines;
  logic          need_drop;
  chunk_t        row_chunk;
  chunk_t        drop_chunk;

  assign span2    = gather_row.span2;
  assign last_row = (rem_i == n_i - 7'd1);

  always_comb begin
    row_first   = gather_addr[63:6];
    row_last    = row_first + 58'(span2);
    row_in_held = held_valid_q && (row_first >= held_first_q) && (row_first <= held_last_q);
    drop_lines  = '0;
    if (row_in_held) drop_lines = 2'(row_first - held_first_q);
    else if (held_valid_q) drop_lines = 2'(held_last_q - held_first_q) + 2'd1;
    read_first  = row_in_held ? held_last_q + 58'd1 : row_first;
    read_lines  = (row_last >= read_first) ? 2'(row_last - read_first) + 2'd1 : 2'd0;
    window_last = (row_in_held && held_last_q > row_last) ? held_last_q : row_last;
    need_drop   = (drop_lines != '0) && !dropped_q;

    // The window holds at most two lines, so its length past row_first is one
    // bit, which keeps the 58-bit subtract off the chunk outputs
    window_two  = span2 || (row_in_held && (held_last_q != row_first));
  end

  assign row_push = value_active_i && gather_addr_valid && !need_drop && both_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      dropped_q    <= 1'b0;
    end else if (flush_i || column_start_i) begin
      held_valid_q <= 1'b0;
      dropped_q    <= 1'b0;
    end else if (row_push) begin
      held_valid_q <= !last_row;
      dropped_q    <= 1'b0;
    end else if (value_active_i && gather_addr_valid && need_drop && chunk_ready_i) begin
      dropped_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_push) begin
      held_first_q <= row_first;
      held_last_q  <= window_last;
    end
  end

  // ===========================================================================
  // Chunks
  // ===========================================================================

  // A drop chunk has no bytes and only pops lines from the window
  always_comb begin
    row_chunk           = '0;
    row_chunk.kind      = KindValue;
    row_chunk.offset    = gather_addr[5:0];
    row_chunk.len       = width_i;
    row_chunk.span2     = span2;
    row_chunk.pos       = pos_i;
    row_chunk.pop       = last_row ? PopWidth'(window_two) + PopWidth'(1) : '0;
    row_chunk.emit      = last_row || (7'(j_i) + 7'd1 == vpb_i);
    row_chunk.index     = ob_first_i;
    row_chunk.count     = 7'(j_i) + 7'd1;
    row_chunk.nulls     = nulls_i;
    row_chunk.column    = column_i;
    row_chunk.row       = tile_row_i;
    row_chunk.tile_last = last_row;
    row_chunk.scan_last = last_row && last_tile_i && last_column_i;

    drop_chunk          = '0;
    drop_chunk.kind     = KindValue;
    drop_chunk.pop      = PopWidth'(drop_lines);
  end

  assign read_beat_o = read_first;
  assign read_lines_o = read_lines;
  assign value_chunk_o = need_drop ? drop_chunk : row_chunk;
  assign value_push_o  = value_active_i && gather_addr_valid &&
      (need_drop ? chunk_ready_i : both_ready_i);
  assign row_push_o = row_push;
  assign last_row_o = last_row;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  window_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_valid_q |-> held_last_q - held_first_q <= 58'd1);

  window_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gather_addr_valid |-> (window_last - row_first) == 58'(window_two));

  address_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_pipe_q[2] |-> 32'(gather_queued) < GatherAhead);

  ring_not_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issued_q - freed_q) <= 8'(RingBeats) && (written_q - freed_q) <= (issued_q - freed_q));

  id_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      id_data_valid_q && !flush_i && !id_restart |-> 32'(id_count) < IdDepth);
`endif

endmodule
