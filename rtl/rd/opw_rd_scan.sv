// =============================================================================
// opw_rd_scan.sv : Column, gather and record scan sequencer
// =============================================================================

module opw_rd_scan
  import opw_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    // command from opw_sched
    input  scan_cmd_t           cmd_i,
    input  logic                cmd_valid_i,
    output logic                cmd_ready_o,
    // column beats
    output col_beat_t           col_o,
    output logic                col_valid_o,
    input  logic                col_ready_i,
    output engine_done_t        done_o,
    output logic                done_valid_o,
    // bursts to the AR arbiter
    output addr_t               burst_addr_o,
    output logic         [ 4:0] burst_beats_o,
    output pasid_t              burst_pasid_o,
    output job_id_t             burst_job_o,
    output logic         [ 3:0] burst_stream_o,
    output logic                burst_valid_o,
    input  logic                burst_ready_i,
    // delivery plan of a multi-column scan
    output logic                striped_o,
    output logic                flush_o,
    output logic         [ 3:0] plan_stream_o,
    output logic         [16:0] plan_beats_o,
    output logic                plan_keep_o,
    output logic                plan_valid_o,
    input  logic                plan_ready_i,
    // read data in plan order
    input  beat_t               src_data_i,
    input  logic                src_valid_i,
    output logic                src_ready_o,
    // row-ID list reads of a gather
    output addr_t               list_addr_o,
    output logic         [ 4:0] list_beats_o,
    output logic                list_valid_o,
    input  logic                list_ready_i,
    input  beat_t               list_data_i,
    input  logic                list_data_valid_i,
    input  logic                drained_i,
    input  job_mask_t           job_kill_i,
    input  job_mask_t           job_error_i
);

  localparam int unsigned PopWidth = 17;
  localparam int unsigned SegCountWidth = 48;
  localparam int unsigned TileRows = 64;
  localparam int unsigned ChunkDepth = 512;
  localparam int unsigned PlanDepth = 64;
  localparam logic [ColIdWidth-1:0] RowIdColumn = ColIdWidth'(MaxColumns);

  localparam logic [1:0] KindValue = 2'd0;
  localparam logic [1:0] KindNullMask = 2'd1;
  localparam logic [1:0] KindEmpty = 2'd3;

  // Both tables are constant and become small ROMs
  function automatic logic [6:0] values_per_beat(input logic [7:0] width);
    values_per_beat = 7'd1;
    for (int w = 1; w <= 64; w++) begin
      if (width == 8'(w)) values_per_beat = 7'(64 / w);
    end
  endfunction

  function automatic logic [6:0] full_bytes(input logic [7:0] width);
    full_bytes = 7'd64;
    for (int w = 1; w <= 64; w++) begin
      if (width == 8'(w)) full_bytes = 7'((64 / w) * w);
    end
  endfunction

  // Open outputs of the library blocks are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  typedef struct packed {
    logic [1:0]            kind;
    logic [5:0]            offset;
    logic [6:0]            len;
    logic                  span2;
    logic [5:0]            pos;
    logic [PopWidth-1:0]   pop;
    logic                  emit;
    logic [2:0]            bitsel;
    logic [5:0]            index;
    logic [6:0]            count;
    logic                  clear;
    logic                  nulls;
    logic [ColIdWidth-1:0] column;
    logic [63:0]           row;        // tile row, the value index is added at extraction
    logic                  tile_last;
    logic                  scan_last;
  } chunk_t;

  typedef struct packed {
    addr_t                    addr;
    logic [SegCountWidth-1:0] beats;
  } segment_t;

  typedef struct packed {
    logic [2:0]  column;
    logic [63:0] start;
    logic [6:0]  n;
    logic [63:0] tile_row;
    logic [57:0] seg_last;
    logic [63:0] tile_next;
    logic        nulls;
    logic [5:0]  nb_offset;
    logic        mask_span2;
    logic        last_tile;
    logic        last_col;
    logic [7:0]  width;
    logic [15:0] stride;
    logic        dense;
    logic [6:0]  vpb;
    logic [6:0]  full;
  } desc_t;

  typedef enum logic [4:0] {
    SIdle,
    SSetupIssue,
    SSetupWait,
    SSetupEnd,
    SSegCalc,
    SWholeSeg,
    STile,
    SStripeLoad,
    SStripeMask,
    SChunk,
    SListSeg,
    SGatherWait,
    SGColStart,
    SGNull,
    SGValPush,
    SEmpty,
    SDrain,
    SAbort
  } state_e;

  state_e    state_q;
  state_e    state_d;

  // ===========================================================================
  // Command registers
  // ===========================================================================

  // The row-ID list address is used at acceptance only
  /* verilator lint_off UNUSEDSIGNAL */
  scan_cmd_t cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      whole_q;
  logic      striped_q;
  logic      accept;

  // Ready stays low until the first cycle after reset
  logic      alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  assign cmd_ready_o = (state_q == SIdle) && alive_q;
  assign accept      = cmd_valid_i && cmd_ready_o;

  always_ff @(posedge clk_i) begin
    if (accept) cmd_q <= cmd_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_q   <= 1'b0;
      striped_q <= 1'b0;
    end else if (accept) begin
      whole_q <= (cmd_i.mode == ScanRecords) ||
          (cmd_i.mode == ScanColumns && cmd_i.num_columns == 4'd1 && cmd_i.col[0].null_bitmap == '0);
      striped_q <= (cmd_i.mode == ScanColumns) &&
          !(cmd_i.num_columns == 4'd1 && cmd_i.col[0].null_bitmap == '0);
    end
  end

  // ===========================================================================
  // Multiplier
  // ===========================================================================

  logic        mul_start;
  logic        mul_busy;
  logic [63:0] mul_a;
  logic [15:0] mul_b;
  logic [63:0] mul_q;

  opw_rd_mul u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (mul_start),
      .a_i      (mul_a),
      .b_i      (mul_b),
      .busy_o   (mul_busy),
      .product_o(mul_q)
  );

  // ===========================================================================
  // Walk state
  // ===========================================================================

  logic      [MaxColumns-1:0][63:0] col_addr_q;
  logic      [           3:0]       col_q;
  logic      [           1:0]       setup_step_q;
  logic      [          63:0]       rows_left_q;
  logic      [          63:0]       tile_row_q;
  logic      [           6:0]       n_q;
  logic      [           6:0]       rem_q;
  logic      [          63:0]       start_q;
  logic      [          63:0]       tile_next_q;
  logic      [          63:0]       seg_last_q;
  logic      [           5:0]       nb_offset_q;
  logic      [          63:0]       list_q;
  logic                             first_tile_q;
  logic      [           5:0]       j_q;
  logic      [           5:0]       pos_q;
  logic      [           5:0]       ob_first_q;
  logic                             list_phase_q;

  // Column streams of a multi-column scan
  logic                             stripe_last_tile_q;
  logic                             stripe_last_col_q;
  logic                             stripe_span2_q;

  // Current column context
  logic      [           7:0]       ctx_width_q;
  logic      [          15:0]       ctx_stride_q;
  logic                             ctx_dense_q;
  logic      [           6:0]       ctx_vpb_q;
  logic      [           6:0]       ctx_full_q;
  logic      [ColIdWidth-1:0]       ctx_column_q;
  logic                             ctx_nulls_q;
  addr_t                            ctx_bitmap_q;
  addr_t                            ctx_base_q;


  scan_col_t                        col_cfg;
  logic                             last_tile;
  logic                             last_column;
  logic      [          63:0]       rows_after;
  logic      [           6:0]       n_after;

  assign col_cfg = cmd_q.col[col_q[2:0]];
  assign last_tile = striped_q ? stripe_last_tile_q : (rows_left_q == 64'(n_q));
  assign last_column = striped_q ? stripe_last_col_q :
      (whole_q || (col_q == cmd_q.num_columns - 4'd1));
  assign rows_after = rows_left_q - 64'(n_q);
  // Only read while the current tile is full, so the next holds rows_left - 64 rows
  assign n_after = (rows_left_q[63:7] != '0) ? 7'(TileRows) : rows_left_q[6:0] - 7'(TileRows);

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
    nv = ctx_dense_q ? ((rem_q < ctx_vpb_q) ? rem_q : ctx_vpb_q) : 7'd1;
    tile_end = (rem_q == nv);
    tail_bytes = 7'(13'(rem_q) * 13'(ctx_width_q));
    chunk_len = ctx_dense_q ? (tile_end ? tail_bytes : ctx_full_q) : ctx_width_q[6:0];
    chunk_index = ctx_dense_q ? 6'(n_q - rem_q) : ob_first_q;
    chunk_emit = ctx_dense_q || tile_end || (7'(j_q) + 7'd1 == ctx_vpb_q);
    step = ctx_dense_q ? 16'(ctx_full_q) : ctx_stride_q;
    next_start = tile_end ? tile_next_q : start_q + 64'(step);
    seg_end = tile_end && (!whole_q || last_tile);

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
    walk_chunk.pos = ctx_dense_q ? 6'd0 : pos_q;
    walk_chunk.pop = chunk_pop;
    walk_chunk.emit = chunk_emit;
    walk_chunk.index = chunk_index;
    walk_chunk.count = ctx_dense_q ? nv : 7'(j_q) + 7'd1;
    walk_chunk.nulls = ctx_nulls_q;
    walk_chunk.column = ctx_column_q;
    walk_chunk.row = tile_row_q;
    walk_chunk.tile_last = tile_end;
    walk_chunk.scan_last = tile_end && last_tile && last_column && !list_phase_q;
  end

  // ===========================================================================
  // Gather rows
  // ===========================================================================

  chunk_t        mask_chunk;
  chunk_t        empty_chunk;
  chunk_t        null_chunk;
  chunk_t        value_chunk;
  logic   [57:0] null_beat;
  logic   [57:0] read_beat;
  logic   [ 1:0] read_lines;
  logic          value_push;
  logic          row_push;
  logic          gather_last_row;
  logic          gather_mul_start;
  logic   [63:0] gather_mul_a;

  always_comb begin
    mask_chunk = '0;
    mask_chunk.kind = KindNullMask;
    mask_chunk.offset = nb_offset_q;
    mask_chunk.span2 = stripe_span2_q;
    mask_chunk.pop = mask_chunk.span2 ? PopWidth'(2) : PopWidth'(1);
    mask_chunk.bitsel = tile_row_q[2:0];
    mask_chunk.count = n_q;

    empty_chunk = '0;
    empty_chunk.kind = KindEmpty;
    empty_chunk.row = cmd_q.row_start;
    empty_chunk.tile_last = 1'b1;
    empty_chunk.scan_last = 1'b1;
  end

  // ===========================================================================
  // Segment and chunk queues
  // ===========================================================================

  logic     flush;
  segment_t seg;
  logic     seg_push;
  logic     seg_ready;
  chunk_t   chunk;
  logic     chunk_push;
  logic     chunk_ready;
  logic     both_ready;

  assign flush      = (state_q == SAbort);
  assign both_ready = seg_ready && chunk_ready;

  desc_t desc;
  logic  desc_valid;
  logic  desc_take;
  logic  setup_done;
  logic  col_head_valid;
  logic  dead;
  logic  setup_col_end;

  opw_rd_scan_issue #(
      .PopWidth     (PopWidth),
      .SegCountWidth(SegCountWidth),
      .PlanDepth    (PlanDepth),
      .desc_t       (desc_t)
  ) u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .striped_i     (striped_q),
      .seg_beat_i    (seg.addr[63:6]),
      .seg_beats_i   (seg.beats),
      .seg_push_i    (seg_push),
      .seg_ready_o   (seg_ready),
      .start_i       (setup_done && striped_q),
      .num_columns_i (cmd_q.num_columns),
      .row_start_i   (cmd_q.row_start),
      .row_count_i   (cmd_q.row_count),
      .col_i         (cmd_q.col),
      .col_addr_i    (col_addr_q),
      .column_end_i  (setup_col_end),
      .column_i      (col_q[2:0]),
      .seg_last_i    (seg_last_q),
      .burst_addr_o  (burst_addr_o),
      .burst_beats_o (burst_beats_o),
      .burst_stream_o(burst_stream_o),
      .burst_valid_o (burst_valid_o),
      .burst_ready_i (burst_ready_i),
      .plan_stream_o (plan_stream_o),
      .plan_beats_o  (plan_beats_o),
      .plan_keep_o   (plan_keep_o),
      .plan_valid_o  (plan_valid_o),
      .plan_ready_i  (plan_ready_i),
      .desc_o        (desc),
      .desc_valid_o  (desc_valid),
      .desc_ready_i  (desc_take)
  );

  assign striped_o     = striped_q;
  assign flush_o       = flush;
  assign burst_pasid_o = cmd_q.pasid;
  assign burst_job_o   = cmd_q.job;

  opw_rd_extract #(
      .PopWidth  (PopWidth),
      .ChunkDepth(ChunkDepth),
      .chunk_t   (chunk_t)
  ) u_extract (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .chunk_i      (chunk),
      .chunk_valid_i(chunk_push),
      .chunk_ready_o(chunk_ready),
      .job_i        (cmd_q.job),
      .src_data_i   (src_data_i),
      .src_valid_i  (src_valid_i),
      .src_ready_o  (src_ready_o),
      .col_o        (col_o),
      .col_valid_o  (col_head_valid),
      .col_ready_i  (col_ready_i && !dead)
  );


  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic        col_taken;
  logic [57:0] list_end_beat;

  assign col_taken     = col_valid_o && col_ready_i;

  // Beats of a killed or failed scan are held back until the flush one cycle later
  assign col_valid_o   = col_head_valid && !dead;
  assign dead          = job_kill_i[cmd_q.job] || job_error_i[cmd_q.job];
  assign list_end_beat = 58'((list_q + 64'({n_q, 3'd0}) - 64'd1) >> 6);

  // Gather rows
  logic tile_ready;
  logic null_valid;
  logic null_take;

  assign null_take = (state_q == SGNull) && both_ready && null_valid;

  opw_rd_gather #(
      .PopWidth(PopWidth),
      .chunk_t (chunk_t)
  ) u_gather (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .dead_i           (dead),
      .begin_i          (state_q == STile && first_tile_q && cmd_q.mode == ScanGather),
      .list_i           (cmd_q.rowid_list),
      .row_start_i      (cmd_q.row_start[60:0]),
      .row_count_i      (cmd_q.row_count[60:0]),
      .list_addr_o      (list_addr_o),
      .list_beats_o     (list_beats_o),
      .list_valid_o     (list_valid_o),
      .list_ready_i     (list_ready_i),
      .list_data_i      (list_data_i),
      .list_data_valid_i(list_data_valid_i),
      .tile_done_i      (row_push && gather_last_row && last_column && !last_tile),
      .tile_ready_o     (tile_ready),
      .column_start_i   (state_q == SGColStart),
      .null_active_i    (state_q == SGNull),
      .null_done_i      (null_take && rem_q == n_q - 7'd1),
      .value_active_i   (state_q == SGValPush),
      .n_i              (n_q),
      .rem_i            (rem_q),
      .j_i              (j_q),
      .pos_i            (pos_q),
      .ob_first_i       (ob_first_q),
      .tile_row_i       (tile_row_q),
      .width_i          (ctx_width_q[6:0]),
      .base_i           (ctx_base_q),
      .bitmap_i         (ctx_bitmap_q),
      .vpb_i            (ctx_vpb_q),
      .nulls_i          (ctx_nulls_q),
      .column_i         (ctx_column_q),
      .last_tile_i      (last_tile),
      .last_column_i    (last_column),
      .mul_start_o      (gather_mul_start),
      .mul_a_o          (gather_mul_a),
      .product_i        (mul_q),
      .both_ready_i     (both_ready),
      .chunk_ready_i    (chunk_ready),
      .read_beat_o      (read_beat),
      .read_lines_o     (read_lines),
      .value_chunk_o    (value_chunk),
      .value_push_o     (value_push),
      .row_push_o       (row_push),
      .last_row_o       (gather_last_row),
      .null_valid_o     (null_valid),
      .null_beat_o      (null_beat),
      .null_chunk_o     (null_chunk)
  );

  always_comb begin
    state_d    = state_q;
    seg        = '0;
    seg_push   = 1'b0;
    chunk      = walk_chunk;
    chunk_push = 1'b0;
    mul_start  = 1'b0;
    mul_a      = cmd_q.row_start;
    mul_b      = col_cfg.stride;

    case (state_q)
      SIdle: begin
        if (accept) begin
          if (cmd_i.row_count == '0) state_d = SEmpty;
          else if (cmd_i.mode == ScanGather) state_d = STile;
          else state_d = SSetupIssue;
        end
      end

      SSetupIssue: begin
        mul_start = 1'b1;
        if (cmd_q.mode == ScanRecords) begin
          mul_a = (setup_step_q == 2'd0) ? cmd_q.row_start : cmd_q.row_count;
          mul_b = (setup_step_q == 2'd0) ? 16'(cmd_q.slot_bytes) : 16'(cmd_q.slot_bytes[7:4]);
        end else if (setup_step_q == 2'd1) begin
          mul_a = cmd_q.row_count - 64'd1;
        end
        state_d = SSetupWait;
      end

      SSetupWait: begin
        if (!mul_busy) begin
          if (setup_step_q == 2'd0) state_d = SSetupIssue;
          else if (striped_q) state_d = SSetupEnd;
          else state_d = SSegCalc;
        end
      end

      SSetupEnd: state_d = (col_q != cmd_q.num_columns - 4'd1) ? SSetupIssue : SStripeLoad;

      SSegCalc: state_d = SWholeSeg;

      SWholeSeg: begin
        seg.addr  = {start_q[63:6], 6'd0};
        seg.beats = SegCountWidth'(seg_last_q[63:6] - start_q[63:6] + 58'd1);
        seg_push  = seg_ready;
        if (seg_ready) state_d = SChunk;
      end

      STile: state_d = SListSeg;

      SStripeLoad: if (desc_valid) state_d = desc.nulls ? SStripeMask : SChunk;

      SStripeMask: begin
        chunk      = mask_chunk;
        chunk_push = chunk_ready;
        if (chunk_ready) state_d = SChunk;
      end

      SChunk: begin
        chunk_push = chunk_ready;
        if (chunk_ready && tile_end) begin
          if (list_phase_q) begin
            state_d = SGatherWait;
          end else if (whole_q) begin
            if (last_tile) state_d = SDrain;
          end else if (last_column && last_tile) begin
            state_d = SDrain;
          end else if (desc_valid) begin
            state_d = desc.nulls ? SStripeMask : SChunk;
          end else begin
            state_d = SStripeLoad;
          end
        end
      end

      SListSeg: begin
        seg.addr  = {list_q[63:6], 6'd0};
        seg.beats = SegCountWidth'(list_end_beat - list_q[63:6] + 58'd1);
        seg_push  = seg_ready;
        if (seg_ready) state_d = SChunk;
      end

      SGatherWait: if (tile_ready) state_d = SGColStart;

      SGColStart: state_d = (col_cfg.null_bitmap != '0) ? SGNull : SGValPush;

      SGNull: begin
        seg.addr   = {null_beat, 6'd0};
        seg.beats  = SegCountWidth'(1);
        chunk      = null_chunk;
        seg_push   = null_take;
        chunk_push = null_take;
        if (null_take && rem_q == n_q - 7'd1) state_d = SGValPush;
      end

      SGValPush: begin
        mul_start  = gather_mul_start;
        mul_a      = gather_mul_a;
        mul_b      = ctx_stride_q;
        seg.addr   = {read_beat, 6'd0};
        seg.beats  = SegCountWidth'(read_lines);
        chunk      = value_chunk;
        chunk_push = value_push;
        seg_push   = row_push && (read_lines != '0);
        if (row_push && gather_last_row) begin
          if (!last_column) state_d = SGColStart;
          else if (!last_tile) state_d = STile;
          else state_d = SDrain;
        end
      end

      SEmpty: begin
        chunk      = empty_chunk;
        chunk_push = chunk_ready;
        if (chunk_ready) state_d = SDrain;
      end

      SDrain: if (col_taken && col_o.scan_last) state_d = SIdle;

      SAbort: if (drained_i) state_d = SIdle;

      default: state_d = SIdle;
    endcase

    if (state_q != SIdle && state_q != SAbort && dead) begin
      state_d    = SAbort;
      seg_push   = 1'b0;
      chunk_push = 1'b0;
    end
  end

  assign desc_take = desc_valid && !dead &&
      ((state_q == SStripeLoad) ||
       (state_q == SChunk && striped_q && chunk_ready && tile_end && !(last_column && last_tile)));
  assign setup_done = (state_q == SSetupEnd) && (col_q == cmd_q.num_columns - 4'd1);
  assign setup_col_end = (state_q == SSetupEnd);

  // ===========================================================================
  // Sequencer registers
  // ===========================================================================

  logic chunk_done;
  logic strided_step;

  assign chunk_done   = chunk_push && (state_q == SChunk);
  assign strided_step = (chunk_done && !ctx_dense_q) || row_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= SIdle;
      col_q              <= '0;
      setup_step_q       <= '0;
      list_phase_q       <= 1'b0;
      rem_q              <= '0;
      n_q                <= '0;
      j_q                <= '0;
      pos_q              <= '0;
      ob_first_q         <= '0;
      done_valid_o       <= 1'b0;
      done_o             <= '0;
      stripe_last_tile_q <= 1'b0;
      stripe_last_col_q  <= 1'b0;
      stripe_span2_q     <= 1'b0;
      first_tile_q       <= 1'b0;
    end else begin
      state_q      <= state_d;
      done_valid_o <= 1'b0;

      // Completion
      if (state_q == SDrain && state_d == SIdle) begin
        done_valid_o <= 1'b1;
        done_o       <= '{job: cmd_q.job, status: StatusOk};
      end
      if (state_q == SAbort && state_d == SIdle) begin
        done_valid_o <= 1'b1;
        done_o <= '{
            job: cmd_q.job,
            status: job_error_i[cmd_q.job] ? StatusMemoryError : StatusAborted
        };
      end

      // Setup steps
      if (accept) begin
        col_q        <= '0;
        setup_step_q <= '0;
        list_phase_q <= 1'b0;
      end
      if (state_q == SSetupWait && !mul_busy) setup_step_q <= setup_step_q + 2'd1;
      if (state_q == SSetupEnd) begin
        setup_step_q <= '0;
        if (col_q != cmd_q.num_columns - 4'd1) col_q <= col_q + 4'd1;
      end

      // Tile and column starts
      if (state_q == STile) begin
        col_q        <= '0;
        list_phase_q <= (cmd_q.mode == ScanGather);
        first_tile_q <= 1'b0;
      end
      if (accept) first_tile_q <= 1'b1;
      if (accept) begin
        n_q <= (cmd_i.row_count >= 64'(TileRows)) ? 7'(TileRows) : 7'(cmd_i.row_count);
      end
      if (state_q == SSegCalc && cmd_q.mode == ScanRecords) begin
        n_q <= (rows_left_q >= 64'(TileRows)) ? 7'(TileRows) : 7'(rows_left_q);
      end
      if (state_q == SWholeSeg || state_q == SListSeg) begin
        rem_q      <= n_q;
        j_q        <= '0;
        pos_q      <= '0;
        ob_first_q <= '0;
      end
      if (state_q == SGColStart) begin
        rem_q      <= '0;
        j_q        <= '0;
        pos_q      <= '0;
        ob_first_q <= '0;
      end

      if (state_q == SGatherWait && tile_ready) begin
        list_phase_q <= 1'b0;
        col_q        <= '0;
      end

      // Value walk
      if (chunk_done) begin
        rem_q <= rem_q - nv;
        if (tile_end && whole_q && !last_tile) begin
          n_q   <= n_after;
          rem_q <= n_after;
        end
      end
      if (strided_step) begin
        if (state_q == SGValPush ? value_chunk.emit : walk_chunk.emit) begin
          j_q        <= '0;
          pos_q      <= '0;
          ob_first_q <= (state_q == SGValPush) ? rem_q[5:0] + 6'd1 : 6'(n_q - rem_q + 7'd1);
        end else begin
          j_q   <= j_q + 6'd1;
          pos_q <= pos_q + ctx_width_q[5:0];
        end
      end
      if (chunk_done && tile_end) begin
        j_q        <= '0;
        pos_q      <= '0;
        ob_first_q <= '0;
      end

      // Next column tile of a multi-column scan
      if (desc_take) begin
        col_q              <= {1'b0, desc.column};
        n_q                <= desc.n;
        rem_q              <= desc.n;
        stripe_last_tile_q <= desc.last_tile;
        stripe_last_col_q  <= desc.last_col;
        stripe_span2_q     <= desc.mask_span2;
        j_q                <= '0;
        pos_q              <= '0;
        ob_first_q         <= '0;
      end

      // Gather row index
      if (null_take) begin
        rem_q <= (rem_q == n_q - 7'd1) ? 7'd0 : rem_q + 7'd1;
      end
      if (row_push) begin
        rem_q <= rem_q + 7'd1;
        if (gather_last_row) begin
          if (!last_column) col_q <= col_q + 4'd1;
          else if (!last_tile) n_q <= n_after;
        end
      end
    end
  end

  // Datapath registers, each written before its state reads it
  always_ff @(posedge clk_i) begin
    if (accept) begin
      rows_left_q <= cmd_i.row_count;
      tile_row_q  <= cmd_i.row_start;
      list_q      <= cmd_i.rowid_list;
      for (int c = 0; c < MaxColumns; c++) col_addr_q[c] <= cmd_i.col[c].base;
    end

    // Setup results
    if (state_q == SSetupWait && !mul_busy) begin
      if (cmd_q.mode == ScanRecords) begin
        if (setup_step_q == 2'd0) begin
          col_addr_q[0] <= cmd_q.col[0].base + mul_q;
          tile_row_q    <= {4'd0, mul_q[63:4]};
        end else begin
          rows_left_q <= mul_q;
        end
      end else if (setup_step_q == 2'd1) begin
        seg_last_q <= mul_q + 64'(col_cfg.width) - 64'd1;
      end else begin
        col_addr_q[col_q[2:0]] <= col_cfg.base + mul_q;
      end
    end
    if (state_q == SSegCalc) begin
      start_q <= col_addr_q[0];
      if (cmd_q.mode == ScanRecords) begin
        seg_last_q <= col_addr_q[0] + {rows_left_q[59:0], 4'd0} - 64'd1;
      end else begin
        seg_last_q <= col_addr_q[0] + seg_last_q;
      end
    end

    // Context for the whole-column walk
    if (state_q == SSegCalc) begin
      ctx_column_q <= '0;
      ctx_nulls_q  <= 1'b0;
      ctx_bitmap_q <= '0;
      ctx_base_q   <= col_addr_q[0];
      if (cmd_q.mode == ScanRecords) begin
        ctx_width_q  <= 8'(LaneBytes);
        ctx_stride_q <= 16'(LaneBytes);
        ctx_dense_q  <= 1'b1;
        ctx_vpb_q    <= 7'(LanesPerBeat);
        ctx_full_q   <= 7'(BeatBytes);
        tile_next_q  <= col_addr_q[0] + 64'(LaneBytes * TileRows);
      end else begin
        ctx_width_q  <= cmd_q.col[0].width;
        ctx_stride_q <= cmd_q.col[0].stride;
        ctx_dense_q  <= (16'(cmd_q.col[0].width) == cmd_q.col[0].stride);
        ctx_vpb_q    <= values_per_beat(cmd_q.col[0].width);
        ctx_full_q   <= full_bytes(cmd_q.col[0].width);
        tile_next_q  <= col_addr_q[0] + 64'({cmd_q.col[0].stride, 6'd0});
      end
    end
    if (state_q == SWholeSeg && seg_ready) seg_last_q <= {6'd0, seg_last_q[63:6]};

    // Context for one column of a gather tile
    if (state_q == SGColStart) begin
      ctx_width_q  <= col_cfg.width;
      ctx_stride_q <= col_cfg.stride;
      ctx_dense_q  <= (16'(col_cfg.width) == col_cfg.stride);
      ctx_vpb_q    <= values_per_beat(col_cfg.width);
      ctx_full_q   <= full_bytes(col_cfg.width);
      ctx_column_q <= ColIdWidth'(col_q);
      ctx_nulls_q  <= (col_cfg.null_bitmap != '0);
      ctx_bitmap_q <= col_cfg.null_bitmap;
      ctx_base_q   <= col_cfg.base;
    end


    // Row-ID list context
    if (state_q == SListSeg) begin
      ctx_width_q  <= 8'd8;
      ctx_stride_q <= 16'd8;
      ctx_dense_q  <= 1'b1;
      ctx_vpb_q    <= 7'd8;
      ctx_full_q   <= 7'(BeatBytes);
      ctx_column_q <= RowIdColumn;
      ctx_nulls_q  <= 1'b0;
      start_q      <= list_q;
      seg_last_q   <= {6'd0, list_end_beat};
    end

    // Walk
    if (chunk_done) begin
      start_q <= next_start;
      if (tile_end && whole_q && !last_tile) begin
        tile_next_q <= tile_next_q + (cmd_q.mode == ScanRecords ?
            64'(LaneBytes * TileRows) : 64'({ctx_stride_q, 6'd0}));
        rows_left_q <= rows_after;
        tile_row_q <= tile_row_q + 64'(TileRows);
      end
    end

    // Context for one column tile of a multi-column scan
    if (desc_take) begin
      ctx_width_q  <= desc.width;
      ctx_stride_q <= desc.stride;
      ctx_dense_q  <= desc.dense;
      ctx_vpb_q    <= desc.vpb;
      ctx_full_q   <= desc.full;
      ctx_column_q <= ColIdWidth'(desc.column);
      ctx_nulls_q  <= desc.nulls;
      start_q      <= desc.start;
      tile_next_q  <= desc.tile_next;
      tile_row_q   <= desc.tile_row;
      seg_last_q   <= {6'd0, desc.seg_last};
      nb_offset_q  <= desc.nb_offset;
    end

    if (row_push && gather_last_row && last_column && !last_tile) begin
      rows_left_q <= rows_after;
      tile_row_q  <= tile_row_q + 64'(TileRows);
      list_q      <= list_q + 64'(TileRows * 8);
    end

    // The first list offset is added after acceptance, off the command input path
    if (state_q == STile && first_tile_q) begin
      list_q <= list_q + {cmd_q.row_start[60:0], 3'd0};
    end

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  command_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && cmd_i.row_count != '0 && cmd_i.mode != ScanRecords |->
      cmd_i.num_columns != 4'd0 && 32'(cmd_i.num_columns) <= MaxColumns);

  record_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && cmd_i.mode == ScanRecords |->
      cmd_i.slot_bytes[3:0] == 4'd0 && cmd_i.slot_bytes != 8'd0);

  walk_in_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SChunk |-> rem_q != 7'd0 && rem_q <= n_q);

  done_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> state_q == SIdle);
`endif

endmodule
