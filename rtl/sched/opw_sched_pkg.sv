// =============================================================================
// opw_sched_pkg.sv : Scheduler job context and plan types
// =============================================================================

package opw_sched_pkg;

  import opw_pkg::*;

  localparam int unsigned RunLevelWidth = 5;
  localparam int unsigned NumTrees = 2;
  localparam logic RunGenTree = 1'b1;  // merge1 and StreamMerge1
  localparam logic [31:0] ContMagic = 32'h4F50_574E;

  // Pass kinds as written to the continuation
  localparam logic [31:0] ContPassRunGen = 32'd0;
  localparam logic [31:0] ContPassMerge = 32'd1;
  localparam logic [31:0] ContPassProbe = 32'd2;
  localparam logic [31:0] ContPassUnmatched = 32'd3;
  localparam logic [31:0] ContPassPartition = 32'd4;

  // Scratchpad segments are given out in aligned powers of two, 2^class
  localparam int unsigned SegClassWidth = 3;
  localparam int unsigned NumSegClasses = 6;
  localparam int unsigned SegWeightBytes = 40960;  // 64 KiB * 5 / 8

  // Run generation scaled to the scratchpad: B = min(32, SpmBytes / (4096 S))
  // blocks a run, which is the segment count over the slot units u. The
  // group and block areas, both double-buffered, take u (1 + B) / 2 segments.
  function automatic int unsigned run_blocks(int unsigned segments, int unsigned slot_units);
    return (segments / slot_units > 32) ? 32 : segments / slot_units;
  endfunction

  function automatic int unsigned rungen_segments(int unsigned segments, int unsigned slot_units);
    return (slot_units * (1 + run_blocks(segments, slot_units)) + 1) / 2;
  endfunction

  // Segments of the narrow (u up to 3) and wide slots, 0 where none can run
  function automatic int unsigned rungen_area_segments(int unsigned segments, logic wide);
    int unsigned span;
    span = 0;
    for (int unsigned u = wide ? 4 : 1; u <= (wide ? 5 : 3); u++) begin
      if (run_blocks(segments, u) != 0 && rungen_segments(segments, u) > span) begin
        span = rungen_segments(segments, u);
      end
    end
    return span;
  endfunction

  // Next pass of a job
  typedef enum logic [2:0] {
    PassCheck,      // filter program load and check
    PassSort,       // run generation or a merge pass
    PassHistogram,
    PassScatter,
    PassBuild,
    PassProbe,
    PassUnmatched
  } pass_e;

  // Life of a job-table entry
  typedef enum logic [3:0] {
    PhFree,
    PhFetch,
    PhContDone,
    PhDescDone,
    PhReady,
    PhRunning,
    PhPassDone,
    PhSuspend,
    PhSuspendWait,
    PhDrain,
    PhComplete,
    PhCmplWait,
    PhRetire,
    PhRetireWait,
    PhHeadWait,
    PhHeadDone
  } phase_e;

  // Where the logged address of a failed job comes from. The upper bit marks
  // an error response on the completion record write, which is logged apart.
  typedef enum logic [2:0] {
    ErrFromStatus       = 3'b000,  // descriptor_addr, scratch_base or 0 by status
    ErrLogged           = 3'b001,  // address reported with the job error
    ErrContinuation     = 3'b010,  // continuation write
    ErrFromStatusCmpl   = 3'b100,
    ErrLoggedCmpl       = 3'b101,
    ErrContinuationCmpl = 3'b110
  } err_src_e;

  function automatic err_src_e with_cmpl_error(err_src_e source);
    return err_src_e'(source | ErrFromStatusCmpl);
  endfunction

  function automatic logic has_cmpl_error(err_src_e source);
    return source inside {ErrFromStatusCmpl, ErrLoggedCmpl, ErrContinuationCmpl};
  endfunction

  // ===========================================================================
  // Job context, one word a job in the context RAM
  // ===========================================================================

  localparam int unsigned PartIndexWidth = 10;
  typedef logic [PartIndexWidth-1:0] part_index_t;

  // Partitioned JOIN: level 1 partitions the tables, level 2 one partition
  typedef struct packed {
    logic        split;        // build side above the on-chip limit
    logic [31:0] capacity;     // C, build tuples on chip
    logic [3:0]  bits1;
    logic [3:0]  bits2;
    logic        sub;          // inside a second-level partition
    logic        side;         // partitioning the probe side
    part_index_t index1;
    part_index_t index2;
    logic [1:0]  head_step;    // header entry being read
    addr_t       probe_head1;  // level 1 probe region
    addr_t       end1;         // end of the level 1 regions
    addr_t       probe_head2;
    addr_t       end2;
    logic [63:0] build_rows;   // partition, or the table on chip
    logic [63:0] probe_rows;
    addr_t       build_addr;
    addr_t       probe_addr;
    addr_t       chain_base;
    logic [63:0] chain_bytes;
    spm_line_t   table_lines;  // hash table of a partition above C, 0 for the allocation
    logic        seeking;      // RESUME on its way to the saved partition
    logic        jump;         // the regions were saved, so no partition pass runs again
    logic        target_sub;
    part_index_t target1;
    part_index_t target2;
  } join_ctx_t;

  typedef struct packed {
    addr_t                    descriptor_addr;
    addr_t                    output_base;
    logic [63:0]              output_size;
    addr_t                    continuation_addr;
    addr_t                    completion_addr;
    queue_id_t                queue_id;
    queue_id_t                origin_queue;
    index_t                   packet_index;
    pasid_t                   pasid;
    logic [63:0]              rows;               // N
    rec_shape_t               shape;
    logic [7:0]               out_bytes;
    logic [5:0]               blocks;             // B, blocks a run
    logic [63:0]              runs;               // runs after run generation
    addr_t                    scratch_base;       // area A
    logic [63:0]              area_bytes;         // N*S, area B follows area A
    logic [RunLevelWidth-1:0] level;              // merge level of the next pass
    logic [63:0]              skip;               // records already emitted
    logic [63:0]              cursor;             // pass-private resume position
    logic                     probe_muted;        // probe only sets match bits
    logic [2:0]               cont_pass;          // pass kind of the continuation
    logic [SegClassWidth-1:0] seg_class;          // partition or hash-table segments
    logic [63:0]              required_bytes;
    logic [63:0]              rows_written;
    logic [63:0]              bytes_written;
    logic                     cont_written;
    join_ctx_t                walk;
  } job_ctx_t;

  // Steps of a JOIN, decided by opw_sched_join
  typedef enum logic [1:0] {
    JoinBegin,
    JoinPassDone,
    JoinHead
  } join_event_e;

  typedef struct packed {
    status_e  status;
    phase_e   phase;    // PhHeadWait reads the next header entry
    pass_e    pass;
    logic     pass_we;
    logic     job_end;  // the hash table is given up
    logic     refused;  // the continuation failed its check
    job_ctx_t ctx;
  } join_step_t;

  // ===========================================================================
  // Descriptor fetch
  // ===========================================================================

  typedef struct packed {
    job_id_t job;
    logic    cont;  // continuation, otherwise descriptor
    logic    head;  // one beat of a partition header
    addr_t   addr;
    pasid_t  pasid;
  } fetch_cmd_t;

  typedef struct packed {
    job_id_t job;
    logic    cont;
    logic    head;
    logic    error;
    addr_t   error_addr;  // burst of the first error response
  } fetch_done_t;

  // Partition walk of a suspended JOIN in continuation beat 0. The four region
  // ends are line offsets from scratch_base, written only when all of them fit.
  localparam int unsigned ContOffsetWidth = 32;
  localparam int unsigned ContRegionLsb = 256;
  localparam int unsigned ContWalkLsb = 448;
  localparam int unsigned ContWalkWidth = 2 * PartIndexWidth + 6;

  // Descriptor RAM holds beats 0 to 6 of a descriptor and, in place of the
  // reserved beat 7, beat 0 of a continuation
  localparam logic [2:0] ContBeat = 3'd7;

  // ===========================================================================
  // Plan of a SORT
  // ===========================================================================

  typedef struct packed {
    status_e                  status;
    pkt_type_e                op;
    logic                     filtered;
    logic [SegClassWidth-1:0] seg_class;
    rec_shape_t               shape;
    logic [7:0]               out_bytes;
    logic [5:0]               blocks;
    logic [63:0]              runs;
    logic [63:0]              area_bytes;
    logic                     wide_rungen;   // run generation needs the larger allocation
    logic                     split;         // JOIN build side above C
    logic [31:0]              capacity;      // C of a JOIN
    logic                     cont_refused;  // pass_kind of a RESUME refused
  } plan_t;

  // Leaf generator start
  typedef struct packed {
    job_id_t     job;
    addr_t       base;
    logic [63:0] run_bytes;
    logic [63:0] run_records;
    logic [63:0] rows;
    logic [5:0]  ways;
    logic [15:0] sets;
    logic        positional;       // resume the runs from saved positions
    merge_ways_t position_count;   // leaf_count of the continuation
    logic        position_sum_ok;  // the positions add up to emitted
  } leaf_plan_t;

  typedef logic [1:0] pos_word_t;  // word of eight run positions

  function automatic desc_table_t table_of(beat_t beat);
    return desc_table_t'(beat[$bits(desc_table_t)-1:0]);
  endfunction

  function automatic desc_job_t job_of(beat_t beat);
    return desc_job_t'(beat[$bits(desc_job_t)-1:0]);
  endfunction

  function automatic job_id_t encode_job(job_mask_t onehot);
    job_id_t index;
    index = '0;
    for (int j = 0; j < MaxJobs; j++) begin
      if (onehot[j]) index = job_id_t'(j);
    end
    return index;
  endfunction

  // ===========================================================================
  // Command builders
  // ===========================================================================

  // Builders take whole records and read only the fields of their command
  /* verilator lint_off UNUSEDSIGNAL */

  // Areas of run generation in scratchpad lines, from the segment base
  function automatic logic [15:0] group_half_lines(rec_shape_t shape);
    return 16'(shape.slot_bytes) << 4;
  endfunction

  function automatic logic [15:0] block_half_lines(rec_shape_t shape, logic [5:0] blocks);
    return 16'(blocks) * group_half_lines(shape);
  endfunction

  function automatic logic [15:0] blocks_in_pass(logic [63:0] rows);
    logic [63:0] blocks;
    blocks = (rows >> 10) + 64'(rows[9:0] != '0);
    return (blocks == '0) ? 16'd1 : blocks[15:0];
  endfunction

  // Without a filter the scan reads only the key columns, key i arriving as
  // column i. A filtered scan reads every column under its own index, because
  // the predicates may name any of them.
  function automatic scan_cmd_t build_scan(job_id_t job, job_ctx_t ctx, desc_job_t desc,
                                           desc_table_t tbl, desc_cols_t [1:0] cols,
                                           logic probe_side);
    scan_cmd_t cmd;
    cmd             = '0;
    cmd.job         = job;
    cmd.pasid       = ctx.pasid;
    cmd.mode        = (tbl.rowid_list != '0) ? ScanGather : ScanColumns;
    cmd.row_count   = tbl.row_count;
    cmd.rowid_list  = tbl.rowid_list;
    cmd.num_columns = desc.num_keys[3:0];
    if (desc.num_predicates != '0) begin
      cmd.num_columns = tbl.num_columns[3:0];
      for (int c = 0; c < MaxColumns; c++) begin
        if (4'(c) < tbl.num_columns[3:0]) begin
          cmd.col[c].base   = cols[c/4].col[c%4].base;
          cmd.col[c].stride = tbl.shape[c].stride;
          cmd.col[c].width  = tbl.shape[c].width;
          if (tbl.shape[c].has_nulls) cmd.col[c].null_bitmap = cols[c/4].col[c%4].null_bitmap;
        end
      end
      return cmd;
    end
    for (int k = 0; k < MaxKeyCols; k++) begin
      logic [2:0] column;
      column = probe_side ? desc.key[k].probe_column[2:0] : desc.key[k].column[2:0];
      if (3'(k) < desc.num_keys[2:0]) begin
        cmd.col[k].base   = cols[column[2]].col[column[1:0]].base;
        cmd.col[k].stride = tbl.shape[column].stride;
        cmd.col[k].width  = tbl.shape[column].width;
        if (tbl.shape[column].has_nulls) begin
          cmd.col[k].null_bitmap = cols[column[2]].col[column[1:0]].null_bitmap;
        end
      end
    end
    return cmd;
  endfunction

  // Key column i of a JOIN is nullable when either side has nulls
  function automatic logic key_nullable(desc_job_t desc, desc_table_t [1:0] tables, int k);
    logic build_nulls;
    logic probe_nulls;
    build_nulls = tables[0].shape[desc.key[k].column[2:0]].has_nulls;
    probe_nulls = tables[1].shape[desc.key[k].probe_column[2:0]].has_nulls;
    return build_nulls || (desc.op == PktJoin) && probe_nulls;
  endfunction

  function automatic norm_cmd_t build_norm(job_id_t job, job_ctx_t ctx, desc_job_t desc,
                                           desc_table_t [1:0] tables, logic probe_side);
    norm_cmd_t cmd;
    cmd           = '0;
    cmd.job       = job;
    cmd.num_keys  = desc.num_keys[2:0];
    cmd.shape     = ctx.shape;
    cmd.row_count = tables[probe_side].row_count;
    for (int k = 0; k < MaxKeyCols; k++) begin
      if (3'(k) < desc.num_keys[2:0]) begin
        cmd.key[k].column = 8'(k);
        if (desc.num_predicates != '0) begin
          cmd.key[k].column = probe_side ? desc.key[k].probe_column : desc.key[k].column;
        end
        cmd.key[k].kind       = desc.key[k].kind;
        cmd.key[k].width      = desc.key[k].width;
        cmd.key[k].nullable   = key_nullable(desc, tables, k);
        cmd.key[k].descending = desc.key[k].descending;
        cmd.key[k].nulls_last = desc.key[k].nulls_last;
      end
    end
    return cmd;
  endfunction

  // Column facts the filter checks predicates against
  function automatic filt_cmd_t build_filt(job_id_t job, job_ctx_t ctx, desc_job_t desc,
                                           desc_table_t [1:0] tables, desc_cols_t [1:0][1:0] cols,
                                           logic check_only, logic probe_side);
    filt_cmd_t cmd;
    cmd = '0;
    cmd.job = job;
    cmd.pasid = ctx.pasid;
    cmd.program_addr = desc.filter_addr;
    cmd.num_predicates = (desc.num_predicates > 8'(MaxPredicates)) ? 4'(MaxPredicates) :
        desc.num_predicates[3:0];
    cmd.tree = desc.filter_tree;
    cmd.is_join = (desc.op == PktJoin);
    cmd.table_sel = probe_side;
    cmd.check_only = check_only;
    cmd.slot_bytes = ctx.shape.slot_bytes;
    for (int t = 0; t < 2; t++) begin
      if (t == 0 || cmd.is_join) begin
        cmd.num_columns[t] = (tables[t].num_columns > 8'(MaxColumns)) ? 4'(MaxColumns) :
            tables[t].num_columns[3:0];
      end
      for (int c = 0; c < MaxColumns; c++) begin
        col_shape_t       shape;
        col_addr_t        addr;
        logic       [6:0] mask;
        shape = tables[t].shape[c];
        addr = cols[t][c/4].col[c%4];
        mask = 7'(shape.width - 8'd1);
        cmd.col[t][c].width = shape.width;
        cmd.col[t][c].basic_ok    = (shape.stride >= 16'(shape.width)) &&
            !(shape.has_nulls && addr.null_bitmap == '0);
        cmd.col[t][c].aligned     = ((addr.base[6:0] & mask) == '0) &&
            ((shape.stride[6:0] & mask) == '0);
      end
    end
    return cmd;
  endfunction

  // A JOIN partitions by hash, level 2 with the hash bits below those of level 1
  function automatic part_cmd_t build_part(job_id_t job, job_ctx_t ctx, desc_job_t desc,
                                           logic scatter, spm_line_t area);
    part_cmd_t cmd;
    join_ctx_t walk;
    walk           = ctx.walk;
    cmd            = '0;
    cmd.job        = job;
    cmd.pasid      = ctx.pasid;
    cmd.scatter    = scatter;
    cmd.hash       = desc.partition_mode[0];
    cmd.bits       = desc.partition_bits[3:0];
    cmd.shape      = ctx.shape;
    cmd.out_base   = ctx.output_base;
    cmd.area_base  = area;
    cmd.area_lines = (SpmLineWidth + 1)'(SpmSegLines) << ctx.seg_class;
    if (desc.op == PktJoin) begin
      cmd.hash      = 1'b1;
      cmd.bits      = walk.sub ? walk.bits2 : walk.bits1;
      cmd.hash_skip = walk.sub ? 6'(walk.bits1) : '0;
      cmd.out_base  = header_base(ctx, walk.side);
    end
    return cmd;
  endfunction

  // Header entry k of the current partition: histogram for k of 0 and 1,
  // offset table for 2 and 3, build side for even k
  function automatic addr_t head_entry(job_ctx_t ctx);
    join_ctx_t walk;
    part_index_t index;
    logic [3:0] bits;
    walk  = ctx.walk;
    index = walk.sub ? walk.index2 : walk.index1;
    bits  = walk.sub ? walk.bits2 : walk.bits1;
    return header_base(
        ctx, walk.head_step[0]
    ) + {50'd0, walk.head_step[1] ? (11'd1 << bits) : 11'd0, 3'd0} + {51'd0, index, 3'd0};
  endfunction

  // Partition region of a side at the current level, header first
  function automatic addr_t header_base(job_ctx_t ctx, logic side);
    if (ctx.walk.sub) return side ? ctx.walk.probe_head2 : ctx.walk.end1;
    return side ? ctx.walk.probe_head1 : ctx.scratch_base;
  endfunction

  // Records of one partition, already in slot format
  function automatic scan_cmd_t build_record_scan(job_id_t job, job_ctx_t ctx, logic side);
    scan_cmd_t cmd;
    cmd             = '0;
    cmd.job         = job;
    cmd.pasid       = ctx.pasid;
    cmd.mode        = ScanRecords;
    cmd.row_count   = side ? ctx.walk.probe_rows : ctx.walk.build_rows;
    cmd.num_columns = 4'd1;
    cmd.col[0].base = side ? ctx.walk.probe_addr : ctx.walk.build_addr;
    cmd.slot_bytes  = ctx.shape.slot_bytes;
    return cmd;
  endfunction

  // 1 KiB of staging a partition, at most the whole scratchpad
  function automatic logic [SegClassWidth-1:0] part_class(logic [3:0] bits, int unsigned max_class);
    if (bits <= 4'd6) return '0;
    if (32'(bits) - 6 > max_class) return SegClassWidth'(max_class);
    return SegClassWidth'(bits - 4'd6);
  endfunction

  // Build tuples that 2^m segments hold, floor(40960 2^m / (20 + T)), T from
  // the slot units u (0 for keys of up to 8 bytes). Only constants are divided.
  function automatic logic [31:0] join_capacity(logic [2:0] slot_units, int unsigned m);
    logic [31:0] capacity;
    capacity = '0;
    for (int u = 0; u <= 5; u++) begin
      if (slot_units == 3'(u)) capacity = 32'((SegWeightBytes << m) / (20 + 16 * u));
    end
    return capacity;
  endfunction

  function automatic logic [2:0] weight_units(rec_shape_t shape);
    return (shape.key_bytes > 8'd8) ? shape.slot_bytes[6:4] : 3'd0;
  endfunction

  // Smallest allocation class that holds the build tuples, else the largest
  function automatic logic [SegClassWidth-1:0] build_class(logic [63:0] rows, rec_shape_t shape,
                                                           int unsigned max_class);
    logic [SegClassWidth-1:0] result;
    result = SegClassWidth'(max_class);
    for (int m = NumSegClasses - 1; m >= 0; m--) begin
      if (m <= max_class && rows <= 64'(join_capacity(weight_units(shape), m))) begin
        result = SegClassWidth'(m);
      end
    end
    return result;
  endfunction

  // Partition bits that leave about C/2 build tuples a partition
  function automatic logic [3:0] split_bits(logic [63:0] rows, logic [31:0] capacity,
                                            logic [3:0] limit);
    logic [3:0] bits;
    bits = limit;
    for (int p = 9; p >= 0; p--) begin
      if ((64'(capacity) << p) >= rows) bits = 4'(p + 1);
    end
    return (bits > limit) ? limit : bits;
  endfunction

  function automatic hjoin_cmd_t build_hjoin(job_id_t job, job_ctx_t ctx, desc_job_t desc,
                                             desc_table_t [1:0] tables, hjoin_phase_e phase,
                                             spm_line_t area);
    hjoin_cmd_t cmd;
    logic [6:0] offset;
    cmd             = '0;
    cmd.job         = job;
    cmd.pasid       = ctx.pasid;
    cmd.phase       = phase;
    cmd.join_type   = desc.join_type;
    cmd.shape       = ctx.shape;
    cmd.build_rows  = ctx.walk.build_rows;
    cmd.area_base   = area;
    cmd.area_lines  = (SpmLineWidth + 1)'(SpmSegLines) << ctx.seg_class;
    cmd.chain_base  = ctx.walk.chain_base;
    cmd.chain_bytes = ctx.walk.chain_bytes;
    if (ctx.walk.table_lines != '0) cmd.area_lines = (SpmLineWidth + 1)'(ctx.walk.table_lines);
    offset = '0;
    for (int k = 0; k < MaxKeyCols; k++) begin
      if (3'(k) < desc.num_keys[2:0]) begin
        cmd.null_valid[k] = key_nullable(desc, tables, k);
        cmd.null_pos[k]   = offset;
        cmd.null_last[k]  = desc.key[k].nulls_last;
        offset            = offset + 7'(desc.key[k].width) + 7'(cmd.null_valid[k]);
      end
    end
    return cmd;
  endfunction

  // Pairs are two row IDs, semi and anti joins emit the probe row ID alone
  function automatic stream_cfg_t build_join_stream(job_id_t job, job_ctx_t ctx, desc_job_t desc,
                                                    logic [63:0] skip);
    stream_cfg_t cfg;
    logic        single;
    single               = (desc.join_type == JoinSemi) || (desc.join_type == JoinAnti);
    cfg                  = '0;
    cfg.job              = job;
    cfg.pasid            = ctx.pasid;
    cfg.base             = ctx.output_base + ctx.bytes_written;
    cfg.limit_bytes      = ctx.output_size - ctx.bytes_written;
    cfg.compact          = 1'b1;
    cfg.shape.key_bytes  = single ? 8'd0 : 8'd8;
    cfg.shape.slot_bytes = 8'd16;
    cfg.out_bytes        = single ? 8'd8 : 8'd16;
    cfg.skip_records     = skip;
    return cfg;
  endfunction

  function automatic bsort_cmd_t build_bsort(job_id_t job, job_ctx_t ctx, spm_line_t base);
    bsort_cmd_t cmd;
    cmd             = '0;
    cmd.job         = job;
    cmd.shape       = ctx.shape;
    cmd.row_count   = ctx.rows;
    cmd.run_records = 32'(ctx.blocks) << 10;
    cmd.group_base  = base;
    cmd.group_lines = group_half_lines(ctx.shape);
    return cmd;
  endfunction

  // merge0 turns bsort halves into blocks, merge1 turns blocks into runs
  function automatic merge_cmd_t build_rungen_merge(logic second, job_id_t job, job_ctx_t ctx,
                                                    spm_line_t base);
    merge_cmd_t cmd;
    spm_line_t  block_base;
    block_base = base + spm_line_t'({group_half_lines(ctx.shape), 1'b0});
    cmd        = '0;
    cmd.job    = job;
    cmd.pasid  = ctx.pasid;
    cmd.src    = MergeFromSpm;
    cmd.shape  = ctx.shape;
    if (!second) begin
      cmd.dst         = MergeToSpm;
      cmd.ways        = 6'd32;
      cmd.sets        = blocks_in_pass(ctx.rows);
      cmd.set_records = 16'd32;
      cmd.in_base     = base;
      cmd.in_lines    = group_half_lines(ctx.shape);
      cmd.out_base    = block_base;
      cmd.out_lines   = block_half_lines(ctx.shape, ctx.blocks);
    end else begin
      cmd.dst         = MergeToStream;
      cmd.ways        = ctx.blocks;
      cmd.sets        = (ctx.runs == '0) ? 16'd1 : ctx.runs[15:0];
      cmd.set_records = 16'd1024;
      cmd.in_base     = block_base;
      cmd.in_lines    = block_half_lines(ctx.shape, ctx.blocks);
    end
    return cmd;
  endfunction

  function automatic beat_t build_continuation(job_ctx_t ctx, logic [31:0] pass_kind);
    beat_t beat;
    beat                          = '0;
    beat[31:0]                    = ContMagic;
    beat[63:32]                   = 32'(ctx.origin_queue);
    beat[95:64]                   = pass_kind;
    beat[127:96]                  = 32'(ctx.level);
    beat[191:128]                 = ctx.skip;
    beat[255:192]                 = ctx.cursor;
    beat[ContRegionLsb+:4*ContOffsetWidth] = {
      ctx.walk.end2[ContOffsetWidth+5:6],
      ctx.walk.probe_head2[ContOffsetWidth+5:6],
      ctx.walk.end1[ContOffsetWidth+5:6],
      ctx.walk.probe_head1[ContOffsetWidth+5:6]
    };
    beat[ContWalkLsb+:ContWalkWidth] = {
      ctx.walk.jump, ctx.walk.bits2, ctx.walk.sub, ctx.walk.index2, ctx.walk.index1
    };
    return beat;
  endfunction

  function automatic completion_t build_completion(job_ctx_t ctx, status_e status);
    completion_t record;
    record              = '0;
    record.signal       = signal_value(status);
    record.status       = status;
    record.queue_id     = 16'(ctx.queue_id);
    record.packet_index = ctx.packet_index;
    if (status == StatusOk || status == StatusSuspended) begin
      record.rows_written      = ctx.rows_written;
      record.bytes_written     = ctx.bytes_written;
      record.continuation_addr = ctx.cont_written ? ctx.continuation_addr : '0;
    end
    if (status == StatusSuspended) record.required_bytes = ctx.required_bytes;
    return record;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
