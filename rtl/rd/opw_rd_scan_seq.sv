// =============================================================================
// opw_rd_scan_seq.sv : Scan command sequencer
// =============================================================================

module opw_rd_scan_seq
  import opw_pkg::*;
#(
    parameter int unsigned SegCountWidth = 48,
    parameter type         chunk_t       = opw_rd_pkg::rd_chunk_t,
    parameter type         desc_t        = opw_rd_pkg::rd_desc_t,
    parameter type         segment_t     = opw_rd_pkg::rd_segment_t
) (
    input  logic                clk_i,
    input  logic                rst_sync_ni,
    // command from opw_sched
    input  scan_cmd_t           cmd_i,
    input  logic                cmd_valid_i,
    output logic                cmd_ready_o,
    output logic                accept_o,
    output scan_cmd_t           cmd_o,
    output scan_col_t           col_cfg_o,
    output logic                whole_o,
    output logic                striped_o,
    output engine_done_t        done_o,
    output logic                done_valid_o,
    // kill, error and drain
    input  job_mask_t           job_kill_next_i,
    input  job_mask_t           job_error_i,
    input  logic                drained_i,
    input  logic                col_taken_i,
    input  logic                col_scan_last_i,
    output logic                dead_o,
    output logic                flush_o,
    // multiplier
    output logic                mul_start_o,
    output logic         [63:0] mul_a_o,
    output logic         [15:0] mul_b_o,
    input  logic                mul_busy_i,
    // walk
    input  chunk_t              walk_chunk_i,
    input  chunk_t              mask_chunk_i,
    input  chunk_t              empty_chunk_i,
    input  logic         [ 6:0] nv_i,
    input  logic                tile_end_i,
    input  logic                last_tile_i,
    input  logic                last_column_i,
    input  logic         [ 6:0] n_after_i,
    input  logic         [63:0] rows_left_i,
    input  logic         [57:0] start_beat_i,
    input  logic         [57:0] seg_last_beat_i,
    input  logic         [57:0] list_beat_i,
    input  logic         [57:0] list_end_beat_i,
    input  logic                dense_i,
    input  logic         [ 5:0] width_i,
    input  logic         [15:0] stride_i,
    // sequencer counters
    output logic         [ 3:0] col_o,
    output logic         [ 1:0] setup_step_o,
    output logic         [ 6:0] n_o,
    output logic         [ 6:0] rem_o,
    output logic         [ 5:0] j_o,
    output logic         [ 5:0] pos_o,
    output logic         [ 5:0] ob_first_o,
    output logic                list_phase_o,
    output logic                stripe_last_tile_o,
    output logic                stripe_last_col_o,
    output logic                stripe_span2_o,
    // sequencer steps
    output logic                setup_load_o,
    output logic                seg_calc_o,
    output logic                whole_seg_o,
    output logic                column_start_o,
    output logic                list_seg_o,
    output logic                list_first_o,
    output logic                chunk_done_o,
    output logic                row_end_o,
    output logic                setup_done_o,
    output logic                setup_col_end_o,
    // column tile descriptors
    // Only the tile fields of a descriptor are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t               desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                desc_valid_i,
    output logic                desc_take_o,
    // segment and chunk queues
    output segment_t            seg_o,
    output logic                seg_push_o,
    input  logic                seg_ready_i,
    output chunk_t              chunk_o,
    output logic                chunk_push_o,
    input  logic                chunk_ready_i,
    // gather rows
    output logic                gather_begin_o,
    output logic                tile_done_o,
    output logic                null_active_o,
    output logic                null_take_o,
    output logic                null_done_o,
    output logic                value_active_o,
    input  logic                tile_ready_i,
    input  logic                null_valid_i,
    input  logic         [57:0] null_beat_i,
    input  chunk_t              null_chunk_i,
    input  logic                gather_mul_start_i,
    input  logic         [63:0] gather_mul_a_i,
    input  logic         [57:0] read_beat_i,
    input  logic         [ 1:0] read_lines_i,
    input  chunk_t              value_chunk_i,
    input  logic                value_push_i,
    input  logic                row_push_i,
    input  logic                last_row_i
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

  localparam int unsigned TileRows = 64;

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

  scan_cmd_t cmd_q;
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
  // Counters
  // ===========================================================================

  logic      [3:0] col_q;
  logic      [1:0] setup_step_q;
  logic      [6:0] n_q;
  logic      [6:0] rem_q;
  logic      [5:0] j_q;
  logic      [5:0] pos_q;
  logic      [5:0] ob_first_q;
  logic            first_tile_q;
  logic            list_phase_q;
  logic            stripe_last_tile_q;
  logic            stripe_last_col_q;
  logic            stripe_span2_q;

  scan_col_t       col_cfg;
  logic            dead;
  logic            both_ready;
  logic            null_take;

  assign col_cfg    = cmd_q.col[col_q[2:0]];
  assign dead       = job_kill_i[cmd_q.job] || job_error_i[cmd_q.job];
  assign both_ready = seg_ready_i && chunk_ready_i;
  assign null_take  = (state_q == SGNull) && both_ready && null_valid_i;

  // ===========================================================================
  // State machine
  // ===========================================================================

  always_comb begin
    state_d      = state_q;
    seg_o        = '0;
    seg_push_o   = 1'b0;
    chunk_o      = walk_chunk_i;
    chunk_push_o = 1'b0;
    mul_start_o  = 1'b0;
    mul_a_o      = cmd_q.row_start;
    mul_b_o      = col_cfg.stride;

    case (state_q)
      SIdle: begin
        if (accept) begin
          if (cmd_i.row_count == '0) state_d = SEmpty;
          else if (cmd_i.mode == ScanGather) state_d = STile;
          else state_d = SSetupIssue;
        end
      end

      SSetupIssue: begin
        mul_start_o = 1'b1;
        if (cmd_q.mode == ScanRecords) begin
          mul_a_o = (setup_step_q == 2'd0) ? cmd_q.row_start : cmd_q.row_count;
          mul_b_o = (setup_step_q == 2'd0) ? 16'(cmd_q.slot_bytes) : 16'(cmd_q.slot_bytes[7:4]);
        end else if (setup_step_q == 2'd1) begin
          mul_a_o = cmd_q.row_count - 64'd1;
        end
        state_d = SSetupWait;
      end

      SSetupWait: begin
        if (!mul_busy_i) begin
          if (setup_step_q == 2'd0) state_d = SSetupIssue;
          else if (striped_q) state_d = SSetupEnd;
          else state_d = SSegCalc;
        end
      end

      SSetupEnd: state_d = (col_q != cmd_q.num_columns - 4'd1) ? SSetupIssue : SStripeLoad;

      SSegCalc: state_d = SWholeSeg;

      SWholeSeg: begin
        seg_o.addr  = {start_beat_i, 6'd0};
        seg_o.beats = SegCountWidth'(seg_last_beat_i - start_beat_i + 58'd1);
        seg_push_o  = seg_ready_i;
        if (seg_ready_i) state_d = SChunk;
      end

      STile: state_d = SListSeg;

      SStripeLoad: if (desc_valid_i) state_d = desc_i.nulls ? SStripeMask : SChunk;

      SStripeMask: begin
        chunk_o      = mask_chunk_i;
        chunk_push_o = chunk_ready_i;
        if (chunk_ready_i) state_d = SChunk;
      end

      SChunk: begin
        chunk_push_o = chunk_ready_i;
        if (chunk_ready_i && tile_end_i) begin
          if (list_phase_q) begin
            state_d = SGatherWait;
          end else if (whole_q) begin
            if (last_tile_i) state_d = SDrain;
          end else if (last_column_i && last_tile_i) begin
            state_d = SDrain;
          end else if (desc_valid_i) begin
            state_d = desc_i.nulls ? SStripeMask : SChunk;
          end else begin
            state_d = SStripeLoad;
          end
        end
      end

      SListSeg: begin
        seg_o.addr  = {list_beat_i, 6'd0};
        seg_o.beats = SegCountWidth'(list_end_beat_i - list_beat_i + 58'd1);
        seg_push_o  = seg_ready_i;
        if (seg_ready_i) state_d = SChunk;
      end

      SGatherWait: if (tile_ready_i) state_d = SGColStart;

      SGColStart: state_d = (col_cfg.null_bitmap != '0) ? SGNull : SGValPush;

      SGNull: begin
        seg_o.addr   = {null_beat_i, 6'd0};
        seg_o.beats  = SegCountWidth'(1);
        chunk_o      = null_chunk_i;
        seg_push_o   = null_take;
        chunk_push_o = null_take;
        if (null_take && rem_q == n_q - 7'd1) state_d = SGValPush;
      end

      SGValPush: begin
        mul_start_o  = gather_mul_start_i;
        mul_a_o      = gather_mul_a_i;
        mul_b_o      = stride_i;
        seg_o.addr   = {read_beat_i, 6'd0};
        seg_o.beats  = SegCountWidth'(read_lines_i);
        chunk_o      = value_chunk_i;
        chunk_push_o = value_push_i;
        seg_push_o   = row_push_i && (read_lines_i != '0);
        if (row_push_i && last_row_i) begin
          if (!last_column_i) state_d = SGColStart;
          else if (!last_tile_i) state_d = STile;
          else state_d = SDrain;
        end
      end

      SEmpty: begin
        chunk_o      = empty_chunk_i;
        chunk_push_o = chunk_ready_i;
        if (chunk_ready_i) state_d = SDrain;
      end

      SDrain: if (col_taken_i && col_scan_last_i) state_d = SIdle;

      SAbort: if (drained_i) state_d = SIdle;

      default: state_d = SIdle;
    endcase

    if (state_q != SIdle && state_q != SAbort && dead) begin
      state_d      = SAbort;
      seg_push_o   = 1'b0;
      chunk_push_o = 1'b0;
    end
  end

  assign desc_take_o = desc_valid_i && !dead &&
      ((state_q == SStripeLoad) ||
       (state_q == SChunk && striped_q && chunk_ready_i && tile_end_i &&
        !(last_column_i && last_tile_i)));

  // ===========================================================================
  // Counter updates
  // ===========================================================================

  logic chunk_done;
  logic strided_step;

  assign chunk_done   = chunk_push_o && (state_q == SChunk);
  assign strided_step = (chunk_done && !dense_i) || row_push_i;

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
      if (state_q == SSetupWait && !mul_busy_i) setup_step_q <= setup_step_q + 2'd1;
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
        n_q <= (rows_left_i >= 64'(TileRows)) ? 7'(TileRows) : 7'(rows_left_i);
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

      if (state_q == SGatherWait && tile_ready_i) begin
        list_phase_q <= 1'b0;
        col_q        <= '0;
      end

      // Value walk
      if (chunk_done) begin
        rem_q <= rem_q - nv_i;
        if (tile_end_i && whole_q && !last_tile_i) begin
          n_q   <= n_after_i;
          rem_q <= n_after_i;
        end
      end
      if (strided_step) begin
        if (state_q == SGValPush ? value_chunk_i.emit : walk_chunk_i.emit) begin
          j_q        <= '0;
          pos_q      <= '0;
          ob_first_q <= (state_q == SGValPush) ? rem_q[5:0] + 6'd1 : 6'(n_q - rem_q + 7'd1);
        end else begin
          j_q   <= j_q + 6'd1;
          pos_q <= pos_q + width_i;
        end
      end
      if (chunk_done && tile_end_i) begin
        j_q        <= '0;
        pos_q      <= '0;
        ob_first_q <= '0;
      end

      // Next column tile of a multi-column scan
      if (desc_take_o) begin
        col_q              <= {1'b0, desc_i.column};
        n_q                <= desc_i.n;
        rem_q              <= desc_i.n;
        stripe_last_tile_q <= desc_i.last_tile;
        stripe_last_col_q  <= desc_i.last_col;
        stripe_span2_q     <= desc_i.mask_span2;
        j_q                <= '0;
        pos_q              <= '0;
        ob_first_q         <= '0;
      end

      // Gather row index
      if (null_take) begin
        rem_q <= (rem_q == n_q - 7'd1) ? 7'd0 : rem_q + 7'd1;
      end
      if (row_push_i) begin
        rem_q <= rem_q + 7'd1;
        if (last_row_i) begin
          if (!last_column_i) col_q <= col_q + 4'd1;
          else if (!last_tile_i) n_q <= n_after_i;
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign accept_o           = accept;
  assign cmd_o              = cmd_q;
  assign col_cfg_o          = col_cfg;
  assign whole_o            = whole_q;
  assign striped_o          = striped_q;
  assign dead_o             = dead;
  assign flush_o            = (state_q == SAbort);

  assign col_o              = col_q;
  assign setup_step_o       = setup_step_q;
  assign n_o                = n_q;
  assign rem_o              = rem_q;
  assign j_o                = j_q;
  assign pos_o              = pos_q;
  assign ob_first_o         = ob_first_q;
  assign list_phase_o       = list_phase_q;
  assign stripe_last_tile_o = stripe_last_tile_q;
  assign stripe_last_col_o  = stripe_last_col_q;
  assign stripe_span2_o     = stripe_span2_q;

  assign setup_load_o       = (state_q == SSetupWait) && !mul_busy_i;
  assign seg_calc_o         = (state_q == SSegCalc);
  assign whole_seg_o        = (state_q == SWholeSeg) && seg_ready_i;
  assign column_start_o     = (state_q == SGColStart);
  assign list_seg_o         = (state_q == SListSeg);
  assign list_first_o       = (state_q == STile) && first_tile_q;
  assign chunk_done_o       = chunk_done;
  assign row_end_o          = row_push_i && last_row_i;
  assign setup_done_o       = (state_q == SSetupEnd) && (col_q == cmd_q.num_columns - 4'd1);
  assign setup_col_end_o    = (state_q == SSetupEnd);

  assign gather_begin_o     = (state_q == STile) && first_tile_q && (cmd_q.mode == ScanGather);
  assign tile_done_o        = row_push_i && last_row_i && last_column_i && !last_tile_i;
  assign null_active_o      = (state_q == SGNull);
  assign null_take_o        = null_take;
  assign null_done_o        = null_take && (rem_q == n_q - 7'd1);
  assign value_active_o     = (state_q == SGValPush);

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
