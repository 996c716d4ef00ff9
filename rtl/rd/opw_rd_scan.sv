// =============================================================================
// opw_rd_scan.sv : Column, gather and record scan sequencer
// =============================================================================

module opw_rd_scan
  import opw_pkg::*;
  import opw_rd_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_sync_ni,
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
    output logic                gather_o,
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
    input  job_mask_t           job_kill_next_i,
    input  job_mask_t           job_error_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  job_mask_t job_kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) job_kill_i <= '0;
    else job_kill_i <= job_kill_next_i;
  end

  localparam int unsigned PopWidth = RdPopWidth;
  localparam int unsigned SegCountWidth = RdSegCountWidth;
  localparam int unsigned ChunkDepth = 512;
  localparam int unsigned PlanDepth = 64;

  // Open outputs of the library blocks are not needed here
  /* verilator lint_off PINCONNECTEMPTY */


  // ===========================================================================
  // Sequencer
  // ===========================================================================

  // The mode and slot size are read inside the sequencer only
  /* verilator lint_off UNUSEDSIGNAL */
  scan_cmd_t                          cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  scan_col_t                          col_cfg;
  logic                               accept;
  logic                               whole;
  logic                               striped;
  logic                               dead;
  logic                               flush;
  logic                               col_head_valid;
  logic                               col_taken;
  logic                               col_held_q;
  job_mask_t                          scan_error;

  logic                               mul_start;
  logic                               mul_busy;
  logic        [          63:0]       mul_a;
  logic        [          15:0]       mul_b;
  logic        [          63:0]       mul_q;

  rd_chunk_t                          walk_chunk;
  rd_chunk_t                          mask_chunk;
  rd_chunk_t                          empty_chunk;
  logic        [           6:0]       nv;
  logic                               tile_end;
  logic                               last_tile;
  logic                               last_column;
  logic        [           6:0]       n_after;
  logic        [          63:0]       rows_left;
  logic        [          57:0]       start_beat;
  logic        [          63:0]       seg_last;
  logic        [          57:0]       list_beat;
  logic        [          57:0]       list_end_beat;
  logic        [MaxColumns-1:0][63:0] col_addr;
  logic        [          63:0]       tile_row;
  // The top width bit is read inside the walk only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [           7:0]       ctx_width;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [          15:0]       ctx_stride;
  logic                               ctx_dense;
  logic        [           6:0]       ctx_vpb;
  logic        [ColIdWidth-1:0]       ctx_column;
  logic                               ctx_nulls;
  addr_t                              ctx_bitmap;
  addr_t                              ctx_base;

  logic        [           3:0]       col_index;
  logic        [           1:0]       setup_step;
  logic        [           6:0]       n;
  logic        [           6:0]       rem;
  logic        [           5:0]       j;
  logic        [           5:0]       pos;
  logic        [           5:0]       ob_first;
  logic                               list_phase;
  logic                               stripe_last_tile;
  logic                               stripe_last_col;
  logic                               stripe_span2;

  logic                               setup_load;
  logic                               seg_calc;
  logic                               whole_seg;
  logic                               column_start;
  logic                               list_seg;
  logic                               list_first;
  logic                               chunk_done;
  logic                               row_end;
  logic                               setup_done;
  logic                               setup_col_end;

  rd_desc_t                           desc;
  logic                               desc_valid;
  logic                               desc_take;
  rd_segment_t                        seg;
  logic                               seg_push;
  logic                               seg_ready;
  rd_chunk_t                          chunk;
  logic                               chunk_push;
  logic                               chunk_ready;

  logic                               gather_begin;
  logic                               tile_done;
  logic                               null_active;
  logic                               null_take;
  logic                               null_done;
  logic                               value_active;
  logic                               tile_ready;
  logic                               null_valid;
  logic        [          57:0]       null_beat;
  rd_chunk_t                          null_chunk;
  logic                               gather_mul_start;
  logic        [          63:0]       gather_mul_a;
  logic        [          57:0]       read_beat;
  logic        [           1:0]       read_lines;
  rd_chunk_t                          value_chunk;
  logic                               value_push;
  logic                               row_push;
  logic                               gather_last_row;

  opw_rd_scan_seq #(
      .SegCountWidth(SegCountWidth),
      .chunk_t      (rd_chunk_t),
      .desc_t       (rd_desc_t),
      .segment_t    (rd_segment_t)
  ) u_seq (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .cmd_i             (cmd_i),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_ready_o       (cmd_ready_o),
      .accept_o          (accept),
      .cmd_o             (cmd_q),
      .col_cfg_o         (col_cfg),
      .whole_o           (whole),
      .striped_o         (striped),
      .done_o            (done_o),
      .done_valid_o      (done_valid_o),
      .job_kill_next_i   (job_kill_next_i),
      .job_error_i       (scan_error),
      .drained_i         (drained_i),
      .col_taken_i       (col_taken),
      .col_scan_last_i   (col_o.scan_last),
      .dead_o            (dead),
      .flush_o           (flush),
      .mul_start_o       (mul_start),
      .mul_a_o           (mul_a),
      .mul_b_o           (mul_b),
      .mul_busy_i        (mul_busy),
      .walk_chunk_i      (walk_chunk),
      .mask_chunk_i      (mask_chunk),
      .empty_chunk_i     (empty_chunk),
      .nv_i              (nv),
      .tile_end_i        (tile_end),
      .last_tile_i       (last_tile),
      .last_column_i     (last_column),
      .n_after_i         (n_after),
      .rows_left_i       (rows_left),
      .start_beat_i      (start_beat),
      .seg_last_beat_i   (seg_last[63:6]),
      .list_beat_i       (list_beat),
      .list_end_beat_i   (list_end_beat),
      .dense_i           (ctx_dense),
      .width_i           (ctx_width[5:0]),
      .stride_i          (ctx_stride),
      .col_o             (col_index),
      .setup_step_o      (setup_step),
      .n_o               (n),
      .rem_o             (rem),
      .j_o               (j),
      .pos_o             (pos),
      .ob_first_o        (ob_first),
      .list_phase_o      (list_phase),
      .stripe_last_tile_o(stripe_last_tile),
      .stripe_last_col_o (stripe_last_col),
      .stripe_span2_o    (stripe_span2),
      .setup_load_o      (setup_load),
      .seg_calc_o        (seg_calc),
      .whole_seg_o       (whole_seg),
      .column_start_o    (column_start),
      .list_seg_o        (list_seg),
      .list_first_o      (list_first),
      .chunk_done_o      (chunk_done),
      .row_end_o         (row_end),
      .setup_done_o      (setup_done),
      .setup_col_end_o   (setup_col_end),
      .desc_i            (desc),
      .desc_valid_i      (desc_valid),
      .desc_take_o       (desc_take),
      .seg_o             (seg),
      .seg_push_o        (seg_push),
      .seg_ready_i       (seg_ready),
      .chunk_o           (chunk),
      .chunk_push_o      (chunk_push),
      .chunk_ready_i     (chunk_ready),
      .gather_begin_o    (gather_begin),
      .tile_done_o       (tile_done),
      .null_active_o     (null_active),
      .null_take_o       (null_take),
      .null_done_o       (null_done),
      .value_active_o    (value_active),
      .tile_ready_i      (tile_ready),
      .null_valid_i      (null_valid),
      .null_beat_i       (null_beat),
      .null_chunk_i      (null_chunk),
      .gather_mul_start_i(gather_mul_start),
      .gather_mul_a_i    (gather_mul_a),
      .read_beat_i       (read_beat),
      .read_lines_i      (read_lines),
      .value_chunk_i     (value_chunk),
      .value_push_i      (value_push),
      .row_push_i        (row_push),
      .last_row_i        (gather_last_row)
  );

  // A read error does not withdraw a beat that the consumer has seen and not
  // yet taken, because only a job kill may withdraw one. The scan fails once
  // that beat is taken or the kill arrives.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_held_q <= 1'b0;
    end else begin
      col_held_q <= col_valid_o && !col_ready_i;
    end
  end

  assign scan_error = col_held_q ? '0 : job_error_i;

  // Beats of a killed or failed scan are held back until the flush one cycle later
  assign col_valid_o   = col_head_valid && !dead;
  assign col_taken     = col_valid_o && col_ready_i;
  assign striped_o     = striped;
  assign flush_o       = flush;
  assign gather_o      = cmd_q.mode == ScanGather;
  assign burst_pasid_o = cmd_q.pasid;
  assign burst_job_o   = cmd_q.job;

  // ===========================================================================
  // Multiplier
  // ===========================================================================

  opw_rd_mul u_mul (
      .clk_i      (clk_i),
      .rst_sync_ni(rst_sync_ni),
      .start_i    (mul_start),
      .a_i        (mul_a),
      .b_i        (mul_b),
      .busy_o     (mul_busy),
      .product_o  (mul_q)
  );

  // ===========================================================================
  // Walk
  // ===========================================================================

  opw_rd_scan_walk #(
      .PopWidth(PopWidth),
      .chunk_t (rd_chunk_t),
      .desc_t  (rd_desc_t)
  ) u_walk (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .start_cmd_i       (cmd_i),
      .accept_i          (accept),
      .cmd_i             (cmd_q),
      .col_cfg_i         (col_cfg),
      .whole_i           (whole),
      .striped_i         (striped),
      .col_i             (col_index),
      .setup_step_i      (setup_step),
      .n_i               (n),
      .rem_i             (rem),
      .j_i               (j),
      .pos_i             (pos),
      .ob_first_i        (ob_first),
      .list_phase_i      (list_phase),
      .stripe_last_tile_i(stripe_last_tile),
      .stripe_last_col_i (stripe_last_col),
      .stripe_span2_i    (stripe_span2),
      .setup_load_i      (setup_load),
      .product_i         (mul_q),
      .seg_calc_i        (seg_calc),
      .whole_seg_i       (whole_seg),
      .column_start_i    (column_start),
      .list_seg_i        (list_seg),
      .list_first_i      (list_first),
      .chunk_done_i      (chunk_done),
      .row_end_i         (row_end),
      .desc_i            (desc),
      .desc_take_i       (desc_take),
      .walk_chunk_o      (walk_chunk),
      .mask_chunk_o      (mask_chunk),
      .empty_chunk_o     (empty_chunk),
      .nv_o              (nv),
      .tile_end_o        (tile_end),
      .last_tile_o       (last_tile),
      .last_column_o     (last_column),
      .n_after_o         (n_after),
      .rows_left_o       (rows_left),
      .start_beat_o      (start_beat),
      .seg_last_o        (seg_last),
      .list_beat_o       (list_beat),
      .list_end_beat_o   (list_end_beat),
      .col_addr_o        (col_addr),
      .tile_row_o        (tile_row),
      .width_o           (ctx_width),
      .stride_o          (ctx_stride),
      .dense_o           (ctx_dense),
      .vpb_o             (ctx_vpb),
      .column_o          (ctx_column),
      .nulls_o           (ctx_nulls),
      .bitmap_o          (ctx_bitmap),
      .base_o            (ctx_base)
  );

  // ===========================================================================
  // Burst issue and delivery plan
  // ===========================================================================

  rd_item_t stripe_item;
  logic     stripe_item_valid;
  logic     stripe_item_ready;
  rd_plan_t plan_head;

  // Two planners walk the same tiles: one issues reads as far ahead as the slot
  // cap allows, the other paces delivery with the chunk walk
  opw_rd_stripe_issue #(
      .PopWidth(PopWidth),
      .item_t  (rd_item_t),
      .plan_t  (rd_plan_t),
      .desc_t  (rd_desc_t)
  ) u_tiles_issue (
      .clk_i        (clk_i),
      .rst_sync_ni  (rst_sync_ni),
      .flush_i      (flush),
      .start_i      (setup_done && striped),
      .num_columns_i(cmd_q.num_columns),
      .row_start_i  (cmd_q.row_start),
      .row_count_i  (cmd_q.row_count),
      .col_i        (cmd_q.col),
      .col_addr_i   (col_addr),
      .item_o       (stripe_item),
      .item_valid_o (stripe_item_valid),
      .item_ready_i (stripe_item_ready)
  );

  opw_rd_stripe_plan #(
      .PopWidth (PopWidth),
      .PlanDepth(PlanDepth),
      .item_t   (rd_item_t),
      .plan_t   (rd_plan_t),
      .desc_t   (rd_desc_t)
  ) u_tiles_plan (
      .clk_i        (clk_i),
      .rst_sync_ni  (rst_sync_ni),
      .flush_i      (flush),
      .start_i      (setup_done && striped),
      .num_columns_i(cmd_q.num_columns),
      .row_start_i  (cmd_q.row_start),
      .row_count_i  (cmd_q.row_count),
      .col_i        (cmd_q.col),
      .col_addr_i   (col_addr),
      .plan_o       (plan_head),
      .plan_valid_o (plan_valid_o),
      .plan_ready_i (plan_ready_i),
      .desc_o       (desc),
      .desc_valid_o (desc_valid),
      .desc_ready_i (desc_take)
  );

  assign plan_stream_o = plan_head.stream;
  assign plan_beats_o  = plan_head.beats;
  assign plan_keep_o   = plan_head.keep;

  opw_rd_scan_issue #(
      .SegCountWidth(SegCountWidth),
      .item_t       (rd_item_t)
  ) u_issue (
      .clk_i              (clk_i),
      .rst_sync_ni        (rst_sync_ni),
      .flush_i            (flush),
      .striped_i          (striped),
      .seg_beat_i         (seg.addr[63:6]),
      .seg_beats_i        (seg.beats),
      .seg_push_i         (seg_push),
      .seg_ready_o        (seg_ready),
      .stripe_item_i      (stripe_item),
      .stripe_item_valid_i(stripe_item_valid),
      .stripe_item_ready_o(stripe_item_ready),
      .col_addr_i         (col_addr),
      .column_end_i       (setup_col_end),
      .column_i           (col_index[2:0]),
      .seg_last_i         (seg_last),
      .burst_addr_o       (burst_addr_o),
      .burst_beats_o      (burst_beats_o),
      .burst_stream_o     (burst_stream_o),
      .burst_valid_o      (burst_valid_o),
      .burst_ready_i      (burst_ready_i)
  );

  // ===========================================================================
  // Extraction
  // ===========================================================================

  opw_rd_extract #(
      .PopWidth  (PopWidth),
      .ChunkDepth(ChunkDepth),
      .chunk_t   (rd_chunk_t)
  ) u_extract (
      .clk_i        (clk_i),
      .rst_sync_ni  (rst_sync_ni),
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
  // Gather rows
  // ===========================================================================

  opw_rd_gather #(
      .PopWidth(PopWidth),
      .chunk_t (rd_chunk_t)
  ) u_gather (
      .clk_i            (clk_i),
      .rst_sync_ni      (rst_sync_ni),
      .flush_i          (flush),
      .dead_i           (dead),
      .begin_i          (gather_begin),
      .list_i           (cmd_q.rowid_list),
      .row_start_i      (cmd_q.row_start[60:0]),
      .row_count_i      (cmd_q.row_count[60:0]),
      .list_addr_o      (list_addr_o),
      .list_beats_o     (list_beats_o),
      .list_valid_o     (list_valid_o),
      .list_ready_i     (list_ready_i),
      .list_data_i      (list_data_i),
      .list_data_valid_i(list_data_valid_i),
      .tile_done_i      (tile_done),
      .tile_ready_o     (tile_ready),
      .column_start_i   (column_start),
      .null_active_i    (null_active),
      .null_done_i      (null_done),
      .value_active_i   (value_active),
      .n_i              (n),
      .rem_i            (rem),
      .j_i              (j),
      .pos_i            (pos),
      .ob_first_i       (ob_first),
      .tile_row_i       (tile_row),
      .width_i          (ctx_width[6:0]),
      .base_i           (ctx_base),
      .bitmap_i         (ctx_bitmap),
      .vpb_i            (ctx_vpb),
      .nulls_i          (ctx_nulls),
      .column_i         (ctx_column),
      .last_tile_i      (last_tile),
      .last_column_i    (last_column),
      .mul_start_o      (gather_mul_start),
      .mul_a_o          (gather_mul_a),
      .product_i        (mul_q),
      .both_ready_i     (seg_ready && chunk_ready),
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

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  col_held_while_dead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dead |-> !col_valid_o);

  col_held_until_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_valid_o && !col_ready_i |=> col_valid_o || job_kill_i[cmd_q.job]);

  segment_push_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_push |-> seg_ready);

  chunk_push_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chunk_push |-> chunk_ready);

  chunk_sources_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(null_take && value_push));
`endif

endmodule
