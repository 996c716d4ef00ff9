// =============================================================================
// opw_sched_join.sv : JOIN pass expansion and partition walk
// =============================================================================

module opw_sched_join
  import opw_pkg::*;
  import opw_sched_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic               clk_i,
    input  logic               rst_sync_ni,
    input  logic               start_i,
    input  join_event_e        event_i,
    input  pass_e              pass_i,
    input  job_ctx_t           ctx_i,
    input  join_type_e         join_type_i,
    input  logic        [63:0] scratch_size_i,
    input  logic        [63:0] build_table_rows_i,
    input  logic        [63:0] part_required_i,
    input  logic        [63:0] join_count_i,
    input  logic        [63:0] join_bytes_i,
    input  logic               join_full_i,
    input  beat_t              head_i,
    output logic               done_o,
    output join_step_t         step_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned TotalSegments = SpmBanks * Cfg.SpmBankLines / SpmSegLines;
  localparam int unsigned MaxSegClass = $clog2(TotalSegments);
  localparam logic [3:0] MaxBits = 4'd10;
  localparam int unsigned AreaLimit = SpmBanks * Cfg.SpmBankLines;
  localparam int unsigned RowsWidth = 24;

  typedef enum logic [2:0] {
    StepIdle,
    StepSum,
    StepTable,
    StepRight,
    StepDecide
  } state_e;

  state_e             state_q;
  join_event_e        event_q;
  pass_e              pass_q;
  job_ctx_t           ctx_q;
  join_type_e         type_q;
  logic        [63:0] size_q;
  logic        [63:0] table_rows_q;
  logic        [63:0] required_q;
  logic        [63:0] count_q;
  logic        [63:0] bytes_q;
  logic               full_q;
  logic        [63:0] value_q;

  // ===========================================================================
  // Inputs and sums
  // ===========================================================================

  join_ctx_t          walk;
  logic               level;
  logic        [ 3:0] level_bits;
  part_index_t        level_index;
  logic        [10:0] level_count;
  addr_t              build_head;
  addr_t              probe_head;
  logic        [63:0] entry_value;
  logic        [ 2:0] entry_slot;

  assign walk        = ctx_q.walk;
  assign level       = walk.sub;
  assign level_bits  = level ? walk.bits2 : walk.bits1;
  assign level_index = level ? walk.index2 : walk.index1;
  assign level_count = 11'd1 << level_bits;
  assign build_head  = header_base(ctx_q, 1'b0);
  assign probe_head  = header_base(ctx_q, 1'b1);

  // Histogram entries come first, the offset table follows at 8 2^p
  always_comb begin
    entry_slot  = (walk.head_step[1] ? level_count[2:0] : 3'd0) + level_index[2:0];
    entry_value = head_i[64*entry_slot+:64];
  end

  logic  [63:0] scratch_end_q;
  addr_t        region_end_q;
  logic  [63:0] rows_sum_q;
  logic  [63:0] bytes_sum_q;
  logic  [63:0] cursor_sum_q;
  addr_t        head_value_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      event_q      <= event_i;
      pass_q       <= pass_i;
      ctx_q        <= ctx_i;
      type_q       <= join_type_i;
      size_q       <= scratch_size_i;
      table_rows_q <= build_table_rows_i;
      required_q   <= part_required_i;
      count_q      <= join_count_i;
      bytes_q      <= join_bytes_i;
      full_q       <= join_full_i;
    end
    if (state_q == StepSum) begin
      scratch_end_q <= ctx_q.scratch_base + size_q;
      region_end_q  <= header_base(ctx_q, walk.side) + required_q;
      rows_sum_q    <= ctx_q.rows_written + count_q;
      bytes_sum_q   <= ctx_q.bytes_written + bytes_q;
      cursor_sum_q  <= ctx_q.cursor + count_q;
      head_value_q  <= (walk.head_step[0] ? probe_head : build_head) + entry_value;
      value_q       <= entry_value;
    end
  end

  // ===========================================================================
  // Saved partition walk
  // ===========================================================================

  // A RESUME adds scratch_base to the saved region offsets, and a suspend
  // turns the region ends back into offsets
  logic                             resume;
  addr_t                [3:0]       region_field;
  addr_t                [3:0]       region_q;
  logic                 [3:0]       bits1_q;
  logic                             walk_ok;
  logic                             walk_ok_q;
  logic                             fits_q;
  logic [ContOffsetWidth-1:0] offset_line[4];
  logic                 [57:0]      size_lines;

  assign resume = walk.seeking && (event_q == JoinBegin);
  assign region_field = {walk.end2, walk.probe_head2, walk.end1, walk.probe_head1};
  assign size_lines = size_q[63:6];

  always_comb begin
    for (int k = 0; k < 4; k++) offset_line[k] = region_field[k][ContOffsetWidth+5:6];
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StepSum) begin
      bits1_q <= split_bits(table_rows_q, walk.capacity, MaxBits);
      for (int k = 0; k < 4; k++) begin
        region_q[k] <= (event_q == JoinBegin) ? ctx_q.scratch_base + region_field[k] :
            region_field[k] - ctx_q.scratch_base;
      end
    end

    // Offsets of a suspend fit the continuation only below 2^32 lines
    if (state_q == StepTable) begin
      fits_q <= 1'b1;
      for (int k = 0; k < 4; k++) begin
        if ((k < 2 || walk.sub) && region_q[k][63:ContOffsetWidth+6] != '0) fits_q <= 1'b0;
      end
      walk_ok_q <= walk_ok;
    end
  end

  // Private fields of a JOIN continuation. The regions of a saved walk rise
  // strictly, because every region starts with its header, and end inside
  // the scratch region.
  always_comb begin
    logic kind_ok;
    logic index_ok;
    logic order_ok;
    logic unused_zero;
    kind_ok = (ctx_q.cont_pass == ContPassProbe[2:0]) ||
        (ctx_q.cont_pass == ContPassUnmatched[2:0]) && (type_q == JoinRight);
    kind_ok = kind_ok && (ctx_q.level == '0) && (ctx_q.cursor <= ctx_q.skip);
    index_ok = (11'(walk.target1) < (11'd1 << bits1_q)) && (walk.target_sub ?
        (walk.bits2 != '0) && (walk.bits2 <= MaxBits) &&
        (11'(walk.target2) < (11'd1 << walk.bits2)) :
        (walk.bits2 == '0) && (walk.target2 == '0));
    order_ok = (offset_line[0] != '0) && (offset_line[0] < offset_line[1]) && (walk.target_sub ?
        (offset_line[1] < offset_line[2]) && (offset_line[2] < offset_line[3]) &&
        (58'(offset_line[3]) <= size_lines) :
        (offset_line[2] == '0) && (offset_line[3] == '0) && (58'(offset_line[1]) <= size_lines));
    unused_zero = (offset_line[0] == '0) && (offset_line[1] == '0) && (offset_line[2] == '0) &&
        (offset_line[3] == '0);
    if (!walk.split) begin
      walk_ok = kind_ok && unused_zero && !walk.jump && !walk.target_sub &&
          (walk.target1 == '0) && (walk.target2 == '0) && (walk.bits2 == '0);
    end else begin
      walk_ok = kind_ok && index_ok && (walk.jump ? order_ok : unused_zero);
    end
  end

  // ===========================================================================
  // Hash table of a partition above C
  // ===========================================================================

  // The lines are counted as the hash-join engine places its buckets, tuple
  // store and match bits, plus the on-chip chain lines that the partition may
  // use. Two buckets hold seven tuples of one key and a chain line three, so
  // a partition of one key keeps at most C tuples on chip and chains the rest
  // in the scratch region.
  function automatic logic [SpmLineWidth:0] chain_room(logic [2:0] weight);
    logic [SpmLineWidth:0] lines;
    lines = '0;
    for (int u = 0; u <= 5; u++) begin
      if (weight == 3'(u)) begin
        lines = (SpmLineWidth + 1)'(((SegWeightBytes << MaxSegClass) / (20 + 16 * u) - 7) / 3);
      end
    end
    return lines;
  endfunction

  logic [ RowsWidth-1:0] table_rows;
  logic [           2:0] slot_lanes;
  logic [ RowsWidth-6:0] groups_q;
  logic [ RowsWidth+2:0] tuple_span_q;
  logic [SpmLineWidth:0] bucket_lines;
  logic [SpmLineWidth:0] tuple_lines;
  logic [ RowsWidth+2:0] table_sum_q;
  logic [ RowsWidth+2:0] table_lines_q;
  logic [ RowsWidth+2:0] class_lines;

  assign table_rows = (walk.build_rows > 64'((1 << RowsWidth) - 1)) ? '1 :
      RowsWidth'(walk.build_rows);

  // The buckets of a partition above C are sized for C tuples, as the engine
  // sizes them. Such a partition holds many copies of few keys, and a bucket
  // table for all of its rows would leave no room on chip for their chains.
  logic [RowsWidth-1:0] bucket_rows;

  assign bucket_rows = (walk.build_rows > 64'(walk.capacity)) ? RowsWidth'(walk.capacity) :
      table_rows;
  assign slot_lanes = ctx_q.shape.slot_bytes[6:4];

  always_comb begin
    bucket_lines = (groups_q == '0) ? (SpmLineWidth + 1)'(16) :
        (32'(groups_q) > AreaLimit / 16) ? (SpmLineWidth + 1)'(AreaLimit) :
        (SpmLineWidth + 1)'({groups_q, 4'd0});
    tuple_lines = (tuple_span_q > (RowsWidth + 3)'(AreaLimit)) ? (SpmLineWidth + 1)'(AreaLimit) :
        (SpmLineWidth + 1)'(tuple_span_q);
    class_lines = (RowsWidth + 3)'(SpmSegLines) <<
        build_class(walk.build_rows, ctx_q.shape, MaxSegClass);
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StepSum) begin
      groups_q <= (RowsWidth - 5)'(((RowsWidth + 3)'(bucket_rows) * 5 + 255) >> 8);
      tuple_span_q <= (slot_lanes > 3'd1) ?
          ((RowsWidth + 3)'(table_rows) * (RowsWidth + 3)'(slot_lanes) + (RowsWidth + 3)'(3)) >> 2 :
          '0;
    end
    if (state_q == StepTable) begin
      table_sum_q <= (RowsWidth + 3)'(bucket_lines) + (RowsWidth + 3)'(tuple_lines) +
          (RowsWidth + 3)'(chain_room(weight_units(ctx_q.shape)));
    end

    // A right outer join adds its match bits, one line for 64 of the table
    if (state_q == StepRight) begin
      table_lines_q <= (type_q == JoinRight) ?
          table_sum_q + (table_sum_q >> 6) + (RowsWidth + 3)'(1) : table_sum_q;
    end
  end

  // ===========================================================================
  // Next step
  // ===========================================================================

  // Skipped partitions can emit nothing of this walk type
  function automatic logic nothing_to_emit(join_type_e kind, logic [63:0] build,
                                           logic [63:0] probe);
    logic no_build;
    logic no_probe;
    no_build = (build == '0);
    no_probe = (probe == '0);
    return no_build && no_probe ||
        no_build && (kind inside {JoinInner, JoinSemi, JoinRight}) ||
        no_probe && (kind inside {JoinInner, JoinLeft, JoinSemi, JoinAnti});
  endfunction

  join_step_t step;

  always_comb begin
    join_ctx_t   next;
    logic        advance;
    logic        head_read;
    part_index_t next_index;
    logic        level_end;

    step         = '0;
    step.ctx     = ctx_q;
    step.status  = StatusOk;
    step.phase   = PhReady;
    step.pass    = pass_q;
    step.job_end = 1'b1;
    next         = walk;
    advance      = 1'b0;
    head_read    = 1'b0;

    unique case (event_q)
      // First pass: the on-chip build, or level 1 of the build side
      JoinBegin: begin
        step.pass_we = 1'b1;
        if (resume && !walk_ok_q) begin
          step.status  = StatusInvalidDescriptor;
          step.phase   = PhComplete;
          step.pass_we = 1'b0;
          step.refused = 1'b1;
        end else if (resume && walk.split && walk.jump) begin
          next.bits1       = bits1_q;
          next.sub         = walk.target_sub;
          next.side        = 1'b0;
          next.index1      = walk.target1;
          next.index2      = walk.target_sub ? walk.target2 : '0;
          next.head_step   = 2'd0;
          next.seeking     = 1'b0;
          next.jump        = 1'b0;
          next.probe_head1 = region_q[0];
          next.end1        = region_q[1];
          next.probe_head2 = region_q[2];
          next.end2        = region_q[3];
          step.pass        = PassScatter;
          head_read        = 1'b1;
        end else if (!walk.split) begin
          next.build_rows  = table_rows_q;
          next.chain_base  = ctx_q.scratch_base;
          next.chain_bytes = size_q;
          next.table_lines = '0;
          step.pass        = PassBuild;
        end else begin
          next.bits1 = split_bits(table_rows_q, walk.capacity, MaxBits);
          next.sub = 1'b0;
          next.side = 1'b0;
          next.index1 = '0;
          step.pass = PassHistogram;
          step.ctx.seg_class =
              part_class(split_bits(table_rows_q, walk.capacity, MaxBits), MaxSegClass);
        end
      end

      JoinHead: begin
        unique case (walk.head_step)
          2'd0: begin
            next.build_rows = value_q;
            next.head_step  = 2'd1;
            head_read       = 1'b1;
          end
          2'd1: begin
            next.probe_rows = value_q;
            next.head_step  = 2'd2;
            if (nothing_to_emit(type_q, walk.build_rows, value_q)) advance = 1'b1;
            else head_read = 1'b1;
          end
          2'd2: begin
            next.build_addr = head_value_q;
            next.head_step  = 2'd3;
            head_read       = 1'b1;
          end
          default: begin
            next.probe_addr = head_value_q;
            next.head_step  = 2'd0;
            step.pass_we    = 1'b1;
            if (!walk.sub && walk.build_rows > 64'(walk.capacity)) begin
              next.sub = 1'b1;
              next.side = 1'b0;
              next.bits2 = split_bits(walk.build_rows, walk.capacity, MaxBits);
              step.pass = PassHistogram;
              step.ctx.seg_class =
                  part_class(split_bits(walk.build_rows, walk.capacity, MaxBits), MaxSegClass);
            end else begin
              next.chain_base  = walk.sub ? walk.end2 : walk.end1;
              next.chain_bytes = scratch_end_q - (walk.sub ? walk.end2 : walk.end1);
              next.seeking     = 1'b0;
              next.table_lines = '0;
              if (walk.build_rows > 64'(walk.capacity) && table_lines_q < class_lines) begin
                next.table_lines = spm_line_t'(table_lines_q);
              end
              step.pass          = PassBuild;
              step.ctx.seg_class = build_class(walk.build_rows, ctx_q.shape, MaxSegClass);
            end
          end
        endcase
      end

      default: begin
        unique case (pass_q)
          // A region that does not fit ends the job before its scatter
          PassHistogram: begin
            step.pass_we = 1'b1;
            if (region_end_q > scratch_end_q) begin
              step.status = StatusScratchOverflow;
              step.phase  = PhComplete;
            end else begin
              step.pass    = PassScatter;
              step.job_end = 1'b0;
              if (walk.side && walk.sub) next.end2 = region_end_q;
              else if (walk.side) next.end1 = region_end_q;
              else if (walk.sub) next.probe_head2 = region_end_q;
              else next.probe_head1 = region_end_q;
            end
          end

          PassScatter: begin
            step.pass_we = 1'b1;
            if (!walk.side) begin
              next.side = 1'b1;
              step.pass = PassHistogram;
            end else begin
              next.side      = 1'b0;
              next.head_step = 2'd0;
              head_read      = 1'b1;
              if (walk.sub) next.index2 = (walk.seeking && walk.target_sub) ? walk.target2 : '0;
              else next.index1 = walk.seeking ? walk.target1 : '0;
            end
          end

          PassBuild: begin
            step.pass_we = 1'b1;
            step.pass    = PassProbe;
            step.job_end = 1'b0;
          end

          // Probe and unmatched passes write the output region
          default: begin
            step.ctx.rows_written  = rows_sum_q;
            step.ctx.bytes_written = bytes_sum_q;
            if (full_q) begin
              step.ctx.skip   = ctx_q.skip + rows_sum_q;
              step.ctx.cursor = cursor_sum_q;
              step.phase      = PhSuspend;
              if (walk.split) begin
                next.jump        = fits_q;
                next.probe_head1 = fits_q ? region_q[0] : '0;
                next.end1        = fits_q ? region_q[1] : '0;
                next.probe_head2 = fits_q && walk.sub ? region_q[2] : '0;
                next.end2        = fits_q && walk.sub ? region_q[3] : '0;
                if (!walk.sub) begin
                  next.bits2  = '0;
                  next.index2 = '0;
                end
              end
            end else if (pass_q == PassProbe && type_q == JoinRight) begin
              step.pass_we    = 1'b1;
              step.pass       = PassUnmatched;
              step.job_end    = 1'b0;
              step.ctx.cursor = ctx_q.probe_muted ? ctx_q.cursor : '0;
            end else begin
              step.ctx.cursor      = '0;
              step.ctx.probe_muted = 1'b0;
              if (walk.split) advance = 1'b1;
              else step.phase = PhComplete;
            end
          end
        endcase
      end
    endcase

    // Next partition of the level, or back to level 1 at the end of level 2
    next_index = level_index + part_index_t'(1);
    level_end  = (11'(level_index) + 11'd1 == level_count);
    if (advance) begin
      next.head_step   = 2'd0;
      next.table_lines = '0;
      step.pass_we     = 1'b0;
      if (!level_end) begin
        head_read = 1'b1;
        if (walk.sub) next.index2 = next_index;
        else next.index1 = next_index;
      end else if (walk.sub && (11'(walk.index1) + 11'd1 != (11'd1 << walk.bits1))) begin
        head_read   = 1'b1;
        next.sub    = 1'b0;
        next.index1 = walk.index1 + part_index_t'(1);
      end else begin
        step.phase = PhComplete;
      end
    end

    // Header reads wait for the scatter writes to be acknowledged
    if (head_read) step.phase = PhHeadWait;
    step.ctx.walk = next;
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StepIdle;
      done_o  <= 1'b0;
      step_o  <= '0;
    end else begin
      done_o <= 1'b0;
      unique case (state_q)
        StepIdle:  if (start_i) state_q <= StepSum;
        StepSum:   state_q <= StepTable;
        StepTable: state_q <= StepRight;
        StepRight: state_q <= StepDecide;
        StepDecide: begin
          step_o  <= step;
          done_o  <= 1'b1;
          state_q <= StepIdle;
        end
        default:   state_q <= StepIdle;
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  no_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StepIdle);

  table_only_above_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && step_o.ctx.walk.table_lines != '0 |->
      step_o.ctx.walk.build_rows > 64'(step_o.ctx.walk.capacity));

  jump_only_when_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StepDecide && resume && walk.jump && walk_ok_q |-> walk.split);

  refused_only_on_resume :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && step_o.refused |-> step_o.status == StatusInvalidDescriptor);

  head_of_split_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StepDecide && event_q == JoinHead |-> walk.split);
`endif

endmodule
