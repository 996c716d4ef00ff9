// =============================================================================
// opw_rd_gather.sv : Gather row addresses, line reuse and chunks
// =============================================================================

module opw_rd_gather
  import opw_pkg::*;
#(
    parameter int unsigned PopWidth = 17,
    parameter type         chunk_t  = logic
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic                    dead_i,
    // row IDs of the tile, from the row-ID column as it is delivered
    input  logic                    list_start_i,
    input  logic                    capture_i,
    input  beat_t                   capture_data_i,
    input  logic                    capture_last_i,
    output logic                    captured_o,
    // column of the tile
    input  logic                    column_start_i,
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
    output logic   [          57:0] null_beat_o,
    output chunk_t                  null_chunk_o
);

  localparam logic [1:0] KindValue = 2'd0;
  localparam logic [1:0] KindNullBit = 2'd2;

  // Row addresses are computed this many rows ahead of the push, one a cycle
  localparam int unsigned GatherAhead = 8;

  // ===========================================================================
  // Row IDs
  // ===========================================================================

  beat_t [ 7:0] rowid_q;
  logic  [ 2:0] capture_q;
  logic         captured_q;
  logic  [63:0] rowid;
  logic  [63:0] null_byte;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
      capture_q  <= '0;
    end else if (list_start_i) begin
      captured_q <= 1'b0;
      capture_q  <= '0;
    end else if (capture_i) begin
      capture_q <= capture_q + 3'd1;
      if (capture_last_i) captured_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) rowid_q[capture_q] <= capture_data_i;
  end

  assign captured_o  = captured_q;
  assign rowid       = rowid_q[rem_i[5:3]][64*rem_i[2:0]+:64];
  assign null_byte   = bitmap_i + (rowid >> 3);
  assign null_beat_o = null_byte[63:6];

  always_comb begin
    null_chunk_o        = '0;
    null_chunk_o.kind   = KindNullBit;
    null_chunk_o.offset = null_byte[5:0];
    null_chunk_o.len    = 7'd1;
    null_chunk_o.pop    = PopWidth'(1);
    null_chunk_o.bitsel = rowid[2:0];
    null_chunk_o.index  = rem_i[5:0];
    null_chunk_o.clear  = (rem_i == 7'd0);
  end

  // ===========================================================================
  // Row addresses
  // ===========================================================================

  logic [ 6:0] issue_rem_q;
  logic [ 2:0] issue_pipe_q;
  logic        gather_issue;
  logic [63:0] gather_addr;
  logic        gather_addr_valid;
  logic [ 3:0] gather_queued;
  logic        row_push;

  // The product of a start appears three cycles later, when issue_pipe_q[2] is set
  assign gather_issue = value_active_i && !dead_i && (issue_rem_q < n_i) &&
      (32'(gather_queued) + 32'(issue_pipe_q[0]) + 32'(issue_pipe_q[1]) +
       32'(issue_pipe_q[2]) < GatherAhead);
  assign mul_start_o = gather_issue;
  assign mul_a_o = rowid_q[issue_rem_q[5:3]][64*issue_rem_q[2:0]+:64];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_rem_q  <= '0;
      issue_pipe_q <= '0;
    end else begin
      issue_pipe_q <= flush_i ? 3'd0 : {issue_pipe_q[1:0], gather_issue};
      if (column_start_i) issue_rem_q <= '0;
      else if (gather_issue) issue_rem_q <= issue_rem_q + 7'd1;
    end
  end

  // The ready is covered by the count check at issue
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (logic [63:0]),
      .Depth(GatherAhead)
  ) u_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (base_i + product_i),
      .in_valid_i (issue_pipe_q[2]),
      .in_ready_o (),
      .out_data_o (gather_addr),
      .out_valid_o(gather_addr_valid),
      .out_ready_i(row_push),
      .count_o    (gather_queued)
  );
  /* verilator lint_on PINCONNECTEMPTY */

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

  assign span2    = (7'(gather_addr[5:0]) + width_i) > 7'd64;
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
    row_chunk.pop       = last_row ? PopWidth'(window_last - row_first) + PopWidth'(1) : '0;
    row_chunk.emit      = last_row || (7'(j_i) + 7'd1 == vpb_i);
    row_chunk.index     = ob_first_i;
    row_chunk.count     = 7'(j_i) + 7'd1;
    row_chunk.nulls     = nulls_i;
    row_chunk.column    = column_i;
    row_chunk.row       = tile_row_i + 64'(ob_first_i);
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

  address_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_pipe_q[2] |-> 32'(gather_queued) < GatherAhead);
`endif

endmodule
