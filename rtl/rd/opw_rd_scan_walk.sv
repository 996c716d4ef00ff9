// =============================================================================
// opw_rd_scan_walk.sv : Scan addresses, column context and chunks
// =============================================================================

module opw_rd_scan_walk
  import opw_pkg::*;
#(
    parameter int unsigned PopWidth = 17,
    parameter type         chunk_t  = opw_rd_pkg::rd_chunk_t,
    parameter type         desc_t   = opw_rd_pkg::rd_desc_t
) (
    input  logic                             clk_i,
    input  logic                             rst_sync_ni,
    // command at acceptance and as held, of which the job, PASID and
    // column widths are read elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  scan_cmd_t                        start_cmd_i,
    input  scan_cmd_t                        cmd_i,
    input  scan_col_t                        col_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             accept_i,
    input  logic                             whole_i,
    input  logic                             striped_i,
    // sequencer counters
    input  logic      [           3:0]       col_i,
    input  logic      [           1:0]       setup_step_i,
    input  logic      [           6:0]       n_i,
    input  logic      [           6:0]       rem_i,
    input  logic      [           5:0]       j_i,
    input  logic      [           5:0]       pos_i,
    input  logic      [           5:0]       ob_first_i,
    input  logic                             list_phase_i,
    input  logic                             stripe_last_tile_i,
    input  logic                             stripe_last_col_i,
    input  logic                             stripe_span2_i,
    // sequencer steps
    input  logic                             setup_load_i,
    input  logic      [          63:0]       product_i,
    input  logic                             seg_calc_i,
    input  logic                             whole_seg_i,
    input  logic                             column_start_i,
    input  logic                             list_seg_i,
    input  logic                             list_first_i,
    input  logic                             chunk_done_i,
    input  logic                             row_end_i,
    // The tile size and stream flags of a descriptor are read in the sequencer
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t                            desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             desc_take_i,
    // chunks
    output chunk_t                           walk_chunk_o,
    output chunk_t                           mask_chunk_o,
    output chunk_t                           empty_chunk_o,
    output logic      [           6:0]       nv_o,
    output logic                             tile_end_o,
    output logic                             last_tile_o,
    output logic                             last_column_o,
    output logic      [           6:0]       n_after_o,
    // addresses
    output logic      [          63:0]       rows_left_o,
    output logic      [          57:0]       start_beat_o,
    output logic      [          63:0]       seg_last_o,
    output logic      [          57:0]       list_beat_o,
    output logic      [          57:0]       list_end_beat_o,
    output logic      [MaxColumns-1:0][63:0] col_addr_o,
    // column context
    output logic      [          63:0]       tile_row_o,
    output logic      [           7:0]       width_o,
    output logic      [          15:0]       stride_o,
    output logic                             dense_o,
    output logic      [           6:0]       vpb_o,
    output logic      [ColIdWidth-1:0]       column_o,
    output logic                             nulls_o,
    output addr_t                            bitmap_o,
    output addr_t                            base_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned TileRows = 64;
  localparam logic [ColIdWidth-1:0] RowIdColumn = ColIdWidth'(MaxColumns);

  localparam logic [1:0] KindValue = 2'd0;
  localparam logic [1:0] KindNullMask = 2'd1;
  localparam logic [1:0] KindEmpty = 2'd3;

  // ===========================================================================
  // Walk registers
  // ===========================================================================

  logic  [MaxColumns-1:0][63:0] col_addr_q;
  logic  [          63:0]       rows_left_q;
  logic  [          63:0]       tile_row_q;
  logic  [          63:0]       start_q;
  logic  [          63:0]       tile_next_q;
  logic  [          63:0]       seg_last_q;
  logic  [           5:0]       nb_offset_q;
  logic  [          63:0]       list_q;

  // Current column context
  logic  [           7:0]       ctx_width_q;
  logic  [          15:0]       ctx_stride_q;
  logic                         ctx_dense_q;
  logic  [           6:0]       ctx_vpb_q;
  logic  [           6:0]       ctx_full_q;
  logic  [ColIdWidth-1:0]       ctx_column_q;
  logic                         ctx_nulls_q;
  addr_t                        ctx_bitmap_q;
  addr_t                        ctx_base_q;

  logic                         last_tile;
  logic                         last_column;
  logic  [          63:0]       rows_after;

  assign last_tile = striped_i ? stripe_last_tile_i : (rows_left_q == 64'(n_i));
  assign last_column = striped_i ? stripe_last_col_i :
      (whole_i || (col_i == cmd_i.num_columns - 4'd1));
  assign rows_after = rows_left_q - 64'(n_i);
  // Only read while the current tile is full, so the next holds rows_left - 64 rows
  assign n_after_o = (rows_left_q[63:7] != '0) ? 7'(TileRows) : rows_left_q[6:0] - 7'(TileRows);
  assign list_end_beat_o = 58'((list_q + 64'({n_i, 3'd0}) - 64'd1) >> 6);

  // ===========================================================================
  // Chunk in the value walk
  // ===========================================================================

  logic   [         6:0] nv;
  logic                  tile_end;
  logic   [         6:0] tail_bytes;
  logic   [         6:0] chunk_len;
  logic   [         5:0] chunk_index;
  logic                  chunk_emit;
  logic   [        63:0] next_start;
  logic   [        15:0] step;
  logic   [PopWidth-1:0] step_beats;
  logic                  seg_end;
  logic   [PopWidth-1:0] chunk_pop;
  chunk_t                walk_chunk;

  always_comb begin
    nv = ctx_dense_q ? ((rem_i < ctx_vpb_q) ? rem_i : ctx_vpb_q) : 7'd1;
    tile_end = (rem_i == nv);
    tail_bytes = 7'(13'(rem_i) * 13'(ctx_width_q));
    chunk_len = ctx_dense_q ? (tile_end ? tail_bytes : ctx_full_q) : ctx_width_q[6:0];
    chunk_index = ctx_dense_q ? 6'(n_i - rem_i) : ob_first_i;
    chunk_emit = ctx_dense_q || tile_end || (7'(j_i) + 7'd1 == ctx_vpb_q);
    step = ctx_dense_q ? 16'(ctx_full_q) : ctx_stride_q;
    next_start = tile_end ? tile_next_q : start_q + 64'(step);
    seg_end = tile_end && (!whole_i || last_tile);

    // Each pop comes from its own short subtraction, in parallel with the address add
    step_beats = 17'((23'(start_q[5:0]) + 23'(step)) >> 6);
    if (seg_end) chunk_pop = PopWidth'(seg_last_q[23:0] + 24'd1 - start_q[29:6]);
    else if (tile_end) chunk_pop = PopWidth'(tile_next_q[29:6] - start_q[29:6]);
    else chunk_pop = step_beats;

    walk_chunk = '0;
    walk_chunk.kind = KindValue;
    walk_chunk.offset = start_q[5:0];
    walk_chunk.len = chunk_len;
    walk_chunk.span2 = (7'(start_q[5:0]) + chunk_len) > 7'd64;
    walk_chunk.pos = ctx_dense_q ? 6'd0 : pos_i;
    walk_chunk.pop = chunk_pop;
    walk_chunk.emit = chunk_emit;
    walk_chunk.index = chunk_index;
    walk_chunk.count = ctx_dense_q ? nv : 7'(j_i) + 7'd1;
    walk_chunk.nulls = ctx_nulls_q;
    walk_chunk.column = ctx_column_q;
    walk_chunk.row = tile_row_q;
    walk_chunk.tile_last = tile_end;
    walk_chunk.scan_last = tile_end && last_tile && last_column && !list_phase_i;
  end

  // ===========================================================================
  // Null mask and empty scan chunks
  // ===========================================================================

  always_comb begin
    mask_chunk_o = '0;
    mask_chunk_o.kind = KindNullMask;
    mask_chunk_o.offset = nb_offset_q;
    mask_chunk_o.span2 = stripe_span2_i;
    mask_chunk_o.pop = stripe_span2_i ? PopWidth'(2) : PopWidth'(1);
    mask_chunk_o.bitsel = tile_row_q[2:0];
    mask_chunk_o.count = n_i;

    empty_chunk_o = '0;
    empty_chunk_o.kind = KindEmpty;
    empty_chunk_o.row = cmd_i.row_start;
    empty_chunk_o.tile_last = 1'b1;
    empty_chunk_o.scan_last = 1'b1;
  end

  // ===========================================================================
  // Register updates
  // ===========================================================================

  // Each register is written before the sequencer step that reads it
  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      rows_left_q <= start_cmd_i.row_count;
      tile_row_q  <= start_cmd_i.row_start;
      list_q      <= start_cmd_i.rowid_list;
      for (int c = 0; c < MaxColumns; c++) col_addr_q[c] <= start_cmd_i.col[c].base;
    end

    // Setup results
    if (setup_load_i) begin
      if (cmd_i.mode == ScanRecords) begin
        if (setup_step_i == 2'd0) begin
          col_addr_q[0] <= cmd_i.col[0].base + product_i;
          tile_row_q    <= {4'd0, product_i[63:4]};
        end else begin
          rows_left_q <= product_i;
        end
      end else if (setup_step_i == 2'd1) begin
        seg_last_q <= product_i + 64'(col_cfg_i.width) - 64'd1;
      end else begin
        col_addr_q[col_i[2:0]] <= col_cfg_i.base + product_i;
      end
    end
    if (seg_calc_i) begin
      start_q <= col_addr_q[0];
      if (cmd_i.mode == ScanRecords) begin
        seg_last_q <= col_addr_q[0] + {rows_left_q[59:0], 4'd0} - 64'd1;
      end else begin
        seg_last_q <= col_addr_q[0] + seg_last_q;
      end
    end

    // Whole-column walk
    if (seg_calc_i) begin
      ctx_column_q <= '0;
      ctx_nulls_q  <= 1'b0;
      ctx_bitmap_q <= '0;
      ctx_base_q   <= col_addr_q[0];
      if (cmd_i.mode == ScanRecords) begin
        ctx_width_q  <= 8'(LaneBytes);
        ctx_stride_q <= 16'(LaneBytes);
        ctx_dense_q  <= 1'b1;
        ctx_vpb_q    <= 7'(LanesPerBeat);
        ctx_full_q   <= 7'(BeatBytes);
        tile_next_q  <= col_addr_q[0] + 64'(LaneBytes * TileRows);
      end else begin
        ctx_width_q  <= cmd_i.col[0].width;
        ctx_stride_q <= cmd_i.col[0].stride;
        ctx_dense_q  <= (16'(cmd_i.col[0].width) == cmd_i.col[0].stride);
        ctx_vpb_q    <= opw_rd_pkg::values_per_beat(cmd_i.col[0].width);
        ctx_full_q   <= opw_rd_pkg::full_bytes(cmd_i.col[0].width);
        tile_next_q  <= col_addr_q[0] + 64'({cmd_i.col[0].stride, 6'd0});
      end
    end
    if (whole_seg_i) seg_last_q <= {6'd0, seg_last_q[63:6]};

    // One column of a gather tile
    if (column_start_i) begin
      ctx_width_q  <= col_cfg_i.width;
      ctx_stride_q <= col_cfg_i.stride;
      ctx_dense_q  <= (16'(col_cfg_i.width) == col_cfg_i.stride);
      ctx_vpb_q    <= opw_rd_pkg::values_per_beat(col_cfg_i.width);
      ctx_full_q   <= opw_rd_pkg::full_bytes(col_cfg_i.width);
      ctx_column_q <= ColIdWidth'(col_i);
      ctx_nulls_q  <= (col_cfg_i.null_bitmap != '0);
      ctx_bitmap_q <= col_cfg_i.null_bitmap;
      ctx_base_q   <= col_cfg_i.base;
    end

    // Row-ID list
    if (list_seg_i) begin
      ctx_width_q  <= 8'd8;
      ctx_stride_q <= 16'd8;
      ctx_dense_q  <= 1'b1;
      ctx_vpb_q    <= 7'd8;
      ctx_full_q   <= 7'(BeatBytes);
      ctx_column_q <= RowIdColumn;
      ctx_nulls_q  <= 1'b0;
      start_q      <= list_q;
      seg_last_q   <= {6'd0, list_end_beat_o};
    end

    // Walk step
    if (chunk_done_i) begin
      start_q <= next_start;
      if (tile_end && whole_i && !last_tile) begin
        tile_next_q <= tile_next_q + (cmd_i.mode == ScanRecords ?
            64'(LaneBytes * TileRows) : 64'({ctx_stride_q, 6'd0}));
        rows_left_q <= rows_after;
        tile_row_q <= tile_row_q + 64'(TileRows);
      end
    end

    // One column tile of a multi-column scan
    if (desc_take_i) begin
      ctx_width_q  <= desc_i.width;
      ctx_stride_q <= desc_i.stride;
      ctx_dense_q  <= desc_i.dense;
      ctx_vpb_q    <= desc_i.vpb;
      ctx_full_q   <= desc_i.full;
      ctx_column_q <= ColIdWidth'(desc_i.column);
      ctx_nulls_q  <= desc_i.nulls;
      start_q      <= desc_i.start;
      tile_next_q  <= desc_i.tile_next;
      tile_row_q   <= desc_i.tile_row;
      seg_last_q   <= {6'd0, desc_i.seg_last};
      nb_offset_q  <= desc_i.nb_offset;
    end

    if (row_end_i && last_column && !last_tile) begin
      rows_left_q <= rows_after;
      tile_row_q  <= tile_row_q + 64'(TileRows);
      list_q      <= list_q + 64'(TileRows * 8);
    end

    // The first list offset is added after acceptance, off the command input path
    if (list_first_i) begin
      list_q <= list_q + {cmd_i.row_start[60:0], 3'd0};
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign walk_chunk_o  = walk_chunk;
  assign nv_o          = nv;
  assign tile_end_o    = tile_end;
  assign last_tile_o   = last_tile;
  assign last_column_o = last_column;
  assign rows_left_o   = rows_left_q;
  assign start_beat_o  = start_q[63:6];
  assign seg_last_o    = seg_last_q;
  assign list_beat_o   = list_q[63:6];
  assign col_addr_o    = col_addr_q;
  assign tile_row_o    = tile_row_q;
  assign width_o       = ctx_width_q;
  assign stride_o      = ctx_stride_q;
  assign dense_o       = ctx_dense_q;
  assign vpb_o         = ctx_vpb_q;
  assign column_o      = ctx_column_q;
  assign nulls_o       = ctx_nulls_q;
  assign bitmap_o      = ctx_bitmap_q;
  assign base_o        = ctx_base_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  walk_values_in_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chunk_done_i |-> nv != 7'd0 && nv <= rem_i);

  walk_chunk_in_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chunk_done_i && ctx_dense_q |-> chunk_len != 7'd0 && chunk_len <= 7'd64);

  walk_single_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {seg_calc_i, column_start_i, list_seg_i, desc_take_i}
  ));
`endif

endmodule
