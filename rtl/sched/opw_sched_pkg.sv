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
    PhRetireWait
  } phase_e;

  // Where the logged address of a failed job comes from
  typedef enum logic [1:0] {
    ErrFromStatus,    // descriptor_addr, scratch_base or 0 by status
    ErrLogged,        // address reported with the job error
    ErrContinuation,  // continuation write
    ErrCompletion     // completion record write
  } err_src_e;

  // ===========================================================================
  // Job context, one word a job in the context RAM
  // ===========================================================================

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
  } job_ctx_t;

  // ===========================================================================
  // Descriptor fetch
  // ===========================================================================

  typedef struct packed {
    job_id_t job;
    logic    cont;  // continuation, otherwise descriptor
    addr_t   addr;
    pasid_t  pasid;
  } fetch_cmd_t;

  typedef struct packed {
    job_id_t job;
    logic    cont;
    logic    error;
    addr_t   error_addr;  // burst of the first error response
  } fetch_done_t;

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
    logic                     wide_rungen;  // run generation needs the larger allocation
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
  } leaf_plan_t;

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

  function automatic part_cmd_t build_part(job_id_t job, job_ctx_t ctx, desc_job_t desc,
                                           logic scatter, spm_line_t area);
    part_cmd_t cmd;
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
    return cmd;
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
    cmd.build_rows  = tables[0].row_count;
    cmd.area_base   = area;
    cmd.area_lines  = (SpmLineWidth + 1)'(SpmSegLines) << ctx.seg_class;
    cmd.chain_base  = desc.scratch_base;
    cmd.chain_bytes = desc.scratch_size;
    offset          = '0;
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
    beat          = '0;
    beat[31:0]    = ContMagic;
    beat[63:32]   = 32'(ctx.origin_queue);
    beat[95:64]   = pass_kind;
    beat[127:96]  = 32'(ctx.level);
    beat[191:128] = ctx.skip;
    beat[255:192] = ctx.cursor;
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
