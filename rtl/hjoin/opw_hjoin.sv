// =============================================================================
// opw_hjoin.sv : Hash-join engine
// =============================================================================

module opw_hjoin
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic               clk_i,
    input  logic               rst_sync_ni,
    input  hjoin_cmd_t         cmd_i,
    input  logic               cmd_valid_i,
    output logic               cmd_ready_o,
    output engine_done_t       done_o,
    output logic               done_valid_o,
    output addr_t              done_addr_o,  // memory error address, with done_o
    input  slot_beat_t         rec_i,
    input  logic               rec_valid_i,
    output logic               rec_ready_o,
    output slot_beat_t         stream_o,
    output logic               stream_valid_o,
    input  logic               stream_ready_i,
    output spm_req_t           spm_wr_req_o,
    output logic               spm_wr_req_valid_o,
    input  logic               spm_wr_req_ready_i,
    output spm_req_t     [7:0] spm_rd_req_o,
    output logic         [7:0] spm_rd_req_valid_o,
    input  logic         [7:0] spm_rd_req_ready_i,
    input  spm_rsp_t     [7:0] spm_rd_rsp_i,
    input  logic         [7:0] spm_rd_rsp_valid_i,
    output rd_bulk_req_t       chain_rd_req_o,
    output logic               chain_rd_req_valid_o,
    input  logic               chain_rd_req_ready_i,
    input  rd_bulk_rsp_t       chain_rd_rsp_i,
    input  logic               chain_rd_rsp_valid_i,
    output logic               chain_rd_rsp_ready_o,
    output wr_ctrl_req_t       chain_wr_req_o,
    output logic               chain_wr_req_valid_o,
    input  logic               chain_wr_req_ready_i,
    input  wr_ctrl_rsp_t       chain_wr_rsp_i,
    input  logic               chain_wr_rsp_valid_i,
    output logic               chain_wr_rsp_ready_o,
    input  job_mask_t          job_kill_next_i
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

  localparam int unsigned AreaLimit = SpmBanks * Cfg.SpmBankLines;
  localparam int unsigned RowsWidth = 24;

  /* verilator lint_off PINCONNECTEMPTY */

  typedef enum logic [2:0] {
    PassIdle,
    PassSetup,
    PassBuild,
    PassProbe,
    PassUnmatched
  } pass_e;

  pass_e pass_q;
  hjoin_cmd_t cmd_q;
  hj_layout_t layout_q;
  logic start_q;
  logic kill;

  // Ready is held low in reset and in the first cycle after it
  logic awake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) awake_q <= 1'b0;
    else awake_q <= 1'b1;
  end

  assign cmd_ready_o = pass_q == PassIdle && awake_q;
  assign kill = pass_q != PassIdle && job_kill_i[cmd_q.job];

  // ===========================================================================
  // Table layout
  // ===========================================================================

  // Buckets per half are build_rows * 5 / 32 rounded up to whole groups of
  // eight, which keeps slot occupancy at or below 80 percent. The chain lines
  // on chip take the rest of the allocation.
  logic [  RowsWidth-1:0] rows;
  logic [  RowsWidth-6:0] groups;
  logic [BucketWidth-1:0] half_buckets;
  logic [ SpmLineWidth:0] bucket_lines;

  assign rows = (cmd_q.build_rows > 64'((1 << RowsWidth) - 1)) ? '1 : RowsWidth'(cmd_q.build_rows);

  // A partition above the on-chip limit C holds many copies of few keys, so
  // its buckets are sized for C tuples and the rest of the allocation is
  // left to its chains. C is taken from a table of the slot sizes, with T of
  // 0 for keys of up to 8 bytes.
  function automatic logic [RowsWidth-1:0] capacity(rec_shape_t shape);
    logic [2:0] slot_units;
    logic [RowsWidth-1:0] result;
    slot_units = (shape.key_bytes > 8'd8) ? shape.slot_bytes[6:4] : 3'd0;
    result = '0;
    for (int u = 0; u <= 5; u++) begin
      if (slot_units == 3'(u)) result = RowsWidth'(AreaLimit * 40 / (20 + 16 * u));
    end
    return result;
  endfunction

  logic [RowsWidth-1:0] limit;
  logic [RowsWidth-1:0] bucket_rows;

  assign limit = capacity(cmd_q.shape);
  assign bucket_rows = (rows > limit) ? limit : rows;
  assign groups = (RowsWidth - 5)'((32'(bucket_rows) * 5 + 255) >> 8);
  assign half_buckets = (groups == '0) ? BucketWidth'(8) :
      (32'(groups) > AreaLimit / 16) ? BucketWidth'(AreaLimit / 2) : BucketWidth'({groups, 3'd0});
  assign bucket_lines = (SpmLineWidth + 1)'({half_buckets, 1'b0});

  // A right outer join keeps one match bit a slot for the allocation and for
  // as many chain lines in memory, and the last line holds the chain lines used
  logic right;
  logic [SpmLineWidth:0] reserved_lines;
  ptr_t memory_lines;

  assign right = cmd_q.join_type == JoinRight;

  // Keys over 8 bytes keep their whole records in a tuple store after the
  // buckets, one record of slot_bytes for each build row
  logic long_keys;
  logic [2:0] slot_lanes;
  logic [Lanes-1:0][63:0] unpacked_word;
  wide_t unpacked_wide;
  hj_rec_t [Lanes-1:0] hash_in;
  logic key_room;
  logic store_ready;
  logic store_idle;
  tuple_t tuple_count_q;
  logic [RowsWidth+2:0] tuple_lanes;
  logic [RowsWidth+2:0] tuple_span;
  logic [SpmLineWidth:0] tuple_lines;
  logic [RowsWidth+2:0] table_lines;

  assign long_keys = slot_lanes > 3'd1;
  assign tuple_lanes = long_keys ? (RowsWidth + 3)'(rows) * (RowsWidth + 3)'(slot_lanes) : '0;
  assign tuple_span = (tuple_lanes + (RowsWidth + 3)'(3)) >> 2;
  assign tuple_lines = tuple_span > (RowsWidth + 3)'(AreaLimit) ? (SpmLineWidth + 1)'(AreaLimit) :
      (SpmLineWidth + 1)'(tuple_span);
  assign table_lines = (RowsWidth + 3)'(bucket_lines) + (RowsWidth + 3)'(tuple_lines) +
      (RowsWidth + 3)'(reserved_lines);
  assign reserved_lines = right ? ((cmd_q.area_lines + (SpmLineWidth + 1)'(63)) >> 6) + 1'b1 : '0;
  assign memory_lines = (cmd_q.chain_bytes[63:6] > 58'(32'hFFFF_FFFF)) ? '1 :
      ptr_t'(cmd_q.chain_bytes[63:6]);

  // ===========================================================================
  // Pass control
  // ===========================================================================

  spm_req_t [1:0] scan_rd_req;
  logic [1:0] scan_rd_valid;
  slot_beat_t scan_stream;
  logic scan_stream_valid;
  rd_bulk_req_t scan_chain_req;
  logic scan_chain_valid;
  logic scan_chain_rsp_ready;
  logic unmatched_done;
  status_e unmatched_status;
  addr_t   unmatched_error_addr;
  logic build_done;
  status_e build_status;
  logic probe_done;
  status_e probe_status;
  addr_t   probe_error_addr;
  spm_req_t [1:0] fetch_rd_req;
  logic [1:0] fetch_rd_valid;
  slot_beat_t fetch_stream;
  logic fetch_stream_valid;
  logic fetch_ready;
  logic fetch_error;
  logic fetch_idle;
  logic unmatched_end_q;
  status_e unmatched_end_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q                 <= PassIdle;
      cmd_q                  <= '0;
      layout_q               <= '0;
      start_q                <= 1'b0;
      done_valid_o           <= 1'b0;
      done_o                 <= '0;
      done_addr_o            <= '0;
      unmatched_end_q        <= 1'b0;
      unmatched_end_status_q <= StatusOk;
    end else begin
      start_q      <= 1'b0;
      done_valid_o <= 1'b0;
      case (pass_q)
        PassIdle: begin
          if (cmd_valid_i && cmd_ready_o) begin
            cmd_q  <= cmd_i;
            pass_q <= PassSetup;
          end
        end
        PassSetup: begin
          layout_q.half_buckets <= half_buckets;
          layout_q.tuple_base <= cmd_q.area_base + SpmLineWidth'(bucket_lines);
          layout_q.no_room <= table_lines > (RowsWidth + 3)'(cmd_q.area_lines);
          layout_q.overflow_base <= cmd_q.area_base + SpmLineWidth'(bucket_lines + tuple_lines);
          layout_q.overflow_lines <= (RowsWidth + 3)'(cmd_q.area_lines) > table_lines ?
              cmd_q.area_lines - SpmLineWidth'(table_lines) : '0;
          layout_q.memory_lines <= (right && memory_lines > ptr_t'(cmd_q.area_lines)) ?
              ptr_t'(cmd_q.area_lines) : memory_lines;
          layout_q.bitmap_base <= cmd_q.area_base + SpmLineWidth'(cmd_q.area_lines - reserved_lines);
          layout_q.bitmap_lines <= right ? reserved_lines - 1'b1 : '0;
          layout_q.meta_line <= cmd_q.area_base + SpmLineWidth'(cmd_q.area_lines - 1'b1);
          start_q <= 1'b1;
          unique case (cmd_q.phase)
            HjoinBuild: pass_q <= PassBuild;
            HjoinProbe: pass_q <= PassProbe;
            default:    pass_q <= PassUnmatched;
          endcase
        end
        PassBuild: begin
          if (build_done) begin
            pass_q       <= PassIdle;
            done_valid_o <= 1'b1;
            done_o       <= '{job: cmd_q.job, status: build_status};
            done_addr_o  <= '0;
          end
        end
        PassProbe: begin
          if (probe_done) begin
            pass_q       <= PassIdle;
            done_valid_o <= 1'b1;
            done_o       <= '{job: cmd_q.job, status: probe_status};
            done_addr_o  <= probe_error_addr;
          end
        end
        default: begin
          if (unmatched_done) begin
            unmatched_end_q        <= 1'b1;
            unmatched_end_status_q <= unmatched_status;
          end
          if (unmatched_end_q && (!long_keys || fetch_idle)) begin
            unmatched_end_q <= 1'b0;
            pass_q <= PassIdle;
            done_valid_o <= 1'b1;
            done_addr_o <= unmatched_error_addr;
            done_o <= '{
                job: cmd_q.job,
                status:
                unmatched_end_status_q
                ==
                StatusOk
                &&
                fetch_error
                &&
                long_keys
                ?
                StatusEccError
                :
                unmatched_end_status_q
            };
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Record input and hash lanes
  // ===========================================================================

  logic running;
  logic unpack_ready;
  hj_rec_t [Lanes-1:0] unpacked;
  logic [Lanes-1:0] unpacked_valid;
  logic unpack_take;
  logic drained;
  logic advance;
  hj_key_t [Lanes-1:0] hashed;
  logic [Lanes-1:0] hashed_valid;
  logic [Lanes-1:0] hash_busy;
  logic consumer_ready;
  logic input_done;
  logic [Lanes-1:0][BloomWidth-1:0] bloom_query;

  assign running = (pass_q == PassBuild || pass_q == PassProbe) && !start_q;
  assign slot_lanes = cmd_q.shape.slot_bytes[6:4];

  // A killed pass drops the rest of its input
  assign rec_ready_o = running && (unpack_ready || kill);

  opw_hjoin_unpack u_unpack (
      .clk_i       (clk_i),
      .rst_sync_ni (rst_sync_ni),
      .start_i     (start_q),
      .slot_lanes_i(slot_lanes),
      .key_bytes_i (cmd_q.shape.key_bytes),
      .single_i    (pass_q == PassBuild),
      .null_valid_i(cmd_q.null_valid),
      .null_pos_i  (cmd_q.null_pos),
      .null_last_i (cmd_q.null_last),
      .rec_i       (rec_i),
      .rec_valid_i (rec_valid_i && running && !kill),
      .rec_ready_o (unpack_ready),
      .out_o       (unpacked),
      .word_o      (unpacked_word),
      .wide_o      (unpacked_wide),
      .out_valid_o (unpacked_valid),
      .out_take_i  (unpack_take),
      .drained_o   (drained)
  );

  assign advance = !hashed_valid[0] || consumer_ready;
  assign unpack_take = advance && unpacked_valid[0] && running &&
      (!long_keys || (pass_q == PassProbe ? key_room : store_ready));
  assign input_done = drained && hash_busy == '0;

  // A long build key enters the table with its tuple-store index in place of
  // the row ID, and the record itself goes to the store
  always_comb begin
    hash_in = unpacked;
    if (long_keys && pass_q == PassBuild) hash_in[0].row_id = 64'(tuple_count_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tuple_count_q <= '0;
    end else if (start_q) begin
      tuple_count_q <= '0;
    end else if (unpack_take && long_keys && pass_q == PassBuild) begin
      tuple_count_q <= tuple_count_q + 1'b1;
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_hash
    opw_hjoin_hash u_hash (
        .clk_i         (clk_i),
        .rst_sync_ni   (rst_sync_ni),
        .advance_i     (advance),
        .flush_i       (start_q),
        .half_buckets_i(layout_q.half_buckets),
        .long_i        (long_keys),
        .area_base_i   (cmd_q.area_base),
        .in_i          (hash_in[l]),
        .word_i        (unpacked_word[l]),
        .in_valid_i    (unpacked_valid[l] && unpack_take),
        .out_o         (hashed[l]),
        .bloom_o       (bloom_query[l]),
        .out_valid_o   (hashed_valid[l]),
        .busy_o        (hash_busy[l])
    );
  end

  // ===========================================================================
  // Bloom filter
  // ===========================================================================

  logic [Lanes-1:0] bloom_hit;
  logic bloom_set;

  assign bloom_set = pass_q == PassBuild && hashed_valid[0] && consumer_ready &&
      !hashed[0].rec.is_null && !kill;

  // Two filter halves, so that each is one layout unit
  logic [BloomParts-1:0][Lanes-1:0] bloom_part_hit;

  for (genvar b = 0; b < BloomParts; b++) begin : g_bloom
    opw_hjoin_bloom #(
        .Parts(BloomParts),
        .Part (b)
    ) u_bloom (
        .clk_i      (clk_i),
        .rst_sync_ni(rst_sync_ni),
        .clear_i    (start_q && pass_q == PassBuild),
        .set_i      (bloom_set),
        .set_index_i(bloom_query[0]),
        .query_i    (bloom_query),
        .hit_o      (bloom_part_hit[b])
    );
  end

  always_comb begin
    bloom_hit = '0;
    for (int b = 0; b < BloomParts; b++) bloom_hit |= bloom_part_hit[b];
  end

  // ===========================================================================
  // Build
  // ===========================================================================

  logic build_ready;
  logic store_pick;
  logic store_hold_q;
  spm_req_t build_wr_req;
  logic build_wr_valid;
  spm_req_t [1:0] build_rd_req;
  logic [1:0] build_rd_valid;

  opw_hjoin_build u_build (
      .clk_i               (clk_i),
      .rst_sync_ni         (rst_sync_ni),
      .start_i             (start_q && pass_q == PassBuild),
      .job_i               (cmd_q.job),
      .pasid_i             (cmd_q.pasid),
      .chain_base_i        (cmd_q.chain_base),
      .area_base_i         (cmd_q.area_base),
      .layout_i            (layout_q),
      .keep_null_i         (cmd_q.join_type == JoinRight),
      .no_room_i           (layout_q.no_room),
      .kill_i              (kill && pass_q == PassBuild),
      .in_i                (hashed[0]),
      .in_valid_i          (hashed_valid[0] && pass_q == PassBuild),
      .in_ready_o          (build_ready),
      .in_done_i           (input_done && store_idle),
      .done_o              (build_done),
      .status_o            (build_status),
      .spm_rd_req_o        (build_rd_req),
      .spm_rd_req_valid_o  (build_rd_valid),
      .spm_rd_req_ready_i  (spm_rd_req_ready_i[1:0] & {2{pass_q == PassBuild}}),
      .spm_rd_rsp_i        (spm_rd_rsp_i[1:0]),
      .spm_rd_rsp_valid_i  (spm_rd_rsp_valid_i[1:0] & {2{pass_q == PassBuild}}),
      .spm_wr_req_o        (build_wr_req),
      .spm_wr_req_valid_o  (build_wr_valid),
      .spm_wr_req_ready_i  (spm_wr_req_ready_i && pass_q == PassBuild && !store_pick),
      .chain_wr_req_o      (chain_wr_req_o),
      .chain_wr_req_valid_o(chain_wr_req_valid_o),
      .chain_wr_req_ready_i(chain_wr_req_ready_i),
      .chain_wr_rsp_i      (chain_wr_rsp_i),
      .chain_wr_rsp_valid_i(chain_wr_rsp_valid_i),
      .chain_wr_rsp_ready_o(chain_wr_rsp_ready_o)
  );

  // Tuple lines take the write port when the build does not need it
  spm_req_t store_wr_req;
  logic store_wr_valid;

  opw_hjoin_store u_store (
      .clk_i       (clk_i),
      .rst_sync_ni (rst_sync_ni),
      .start_i     (start_q),
      .job_i       (cmd_q.job),
      .base_i      (layout_q.tuple_base),
      .slot_lanes_i(slot_lanes),
      .rec_i       (unpacked_wide),
      .push_i      (unpack_take && long_keys && pass_q == PassBuild && !kill),
      .ready_o     (store_ready),
      .flush_i     (drained || kill),
      .idle_o      (store_idle),
      .wr_req_o    (store_wr_req),
      .wr_valid_o  (store_wr_valid),
      .wr_ready_i  (spm_wr_req_ready_i && pass_q == PassBuild && store_pick)
  );

  // A tuple line that was offered keeps the port until it is taken, because a
  // request must stay stable while it waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) store_hold_q <= 1'b0;
    else store_hold_q <= store_pick && !spm_wr_req_ready_i;
  end

  assign store_pick = pass_q == PassBuild && store_wr_valid && (store_hold_q || !build_wr_valid);

  // ===========================================================================
  // Probe
  // ===========================================================================

  logic probe_ready;
  spm_req_t [7:0] probe_rd_req;
  logic [7:0] probe_rd_valid;
  slot_beat_t probe_stream;
  logic probe_stream_valid;
  spm_req_t probe_wr_req;
  logic probe_wr_valid;
  rd_bulk_req_t probe_chain_req;
  logic probe_chain_valid;
  logic probe_chain_rsp_ready;

  // A walk cut short by an abort leaves bursts on the port.
  // Their lines are taken and dropped here, so the chain reader never stalls
  // on them and a later pass never sees them.
  logic chain_stale;
  logic chain_own;

  assign chain_own = chain_rd_rsp_i.job == cmd_q.job &&
      (pass_q == PassProbe || pass_q == PassUnmatched);
  assign chain_stale = chain_rd_rsp_valid_i && !chain_own;

  opw_hjoin_probe u_probe (
      .clk_i               (clk_i),
      .rst_sync_ni         (rst_sync_ni),
      .start_i             (start_q && pass_q == PassProbe),
      .job_i               (cmd_q.job),
      .pasid_i             (cmd_q.pasid),
      .chain_base_i        (cmd_q.chain_base),
      .area_base_i         (cmd_q.area_base),
      .area_lines_i        (cmd_q.area_lines),
      .bitmap_base_i       (layout_q.bitmap_base),
      .join_type_i         (cmd_q.join_type),
      .long_i              (long_keys),
      .tuple_base_i        (layout_q.tuple_base),
      .slot_lanes_i        (slot_lanes),
      .key_i               (unpacked_wide[64+:512]),
      .key_push_i          (unpack_take && long_keys && pass_q == PassProbe),
      .key_room_o          (key_room),
      .kill_i              (kill && pass_q == PassProbe),
      .in_i                (hashed),
      .in_valid_i          (hashed_valid & {Lanes{pass_q == PassProbe}}),
      .in_bloom_i          (bloom_hit),
      .in_ready_o          (probe_ready),
      .in_done_i           (input_done),
      .done_o              (probe_done),
      .status_o            (probe_status),
      .error_addr_o        (probe_error_addr),
      .stream_o            (probe_stream),
      .stream_valid_o      (probe_stream_valid),
      .stream_ready_i      (stream_ready_i),
      .spm_rd_req_o        (probe_rd_req),
      .spm_rd_req_valid_o  (probe_rd_valid),
      .spm_rd_req_ready_i  (spm_rd_req_ready_i & {8{pass_q == PassProbe}}),
      .spm_rd_rsp_i        (spm_rd_rsp_i),
      .spm_rd_rsp_valid_i  (spm_rd_rsp_valid_i & {8{pass_q == PassProbe}}),
      .spm_wr_req_o        (probe_wr_req),
      .spm_wr_req_valid_o  (probe_wr_valid),
      .spm_wr_req_ready_i  (spm_wr_req_ready_i && pass_q == PassProbe),
      .chain_rd_req_o      (probe_chain_req),
      .chain_rd_req_valid_o(probe_chain_valid),
      .chain_rd_req_ready_i(chain_rd_req_ready_i && pass_q == PassProbe),
      .chain_rd_data_i     (chain_rd_rsp_i.data),
      .chain_rd_error_i    (chain_rd_rsp_i.error),
      .chain_rd_rsp_valid_i(chain_rd_rsp_valid_i && chain_own && pass_q == PassProbe),
      .chain_rd_rsp_ready_o(probe_chain_rsp_ready)
  );

  assign consumer_ready = pass_q == PassBuild ? build_ready : probe_ready;

  always_comb begin
    spm_rd_req_o       = probe_rd_req;
    spm_rd_req_valid_o = probe_rd_valid & {8{pass_q == PassProbe}};
    if (pass_q == PassBuild) begin
      spm_rd_req_o[1:0]       = build_rd_req;
      spm_rd_req_valid_o[1:0] = build_rd_valid;
    end else if (pass_q == PassUnmatched) begin
      spm_rd_req_o[1:0]       = scan_rd_req;
      spm_rd_req_valid_o[1:0] = scan_rd_valid;
      spm_rd_req_o[3:2]       = fetch_rd_req;
      spm_rd_req_valid_o[3:2] = fetch_rd_valid;
    end
  end

  always_comb begin
    spm_wr_req_o       = probe_wr_req;
    spm_wr_req_valid_o = pass_q == PassProbe && probe_wr_valid;
    if (pass_q == PassBuild) begin
      spm_wr_req_o       = store_pick ? store_wr_req : build_wr_req;
      spm_wr_req_valid_o = build_wr_valid || store_wr_valid;
    end
  end

  // ===========================================================================
  // Unmatched pass
  // ===========================================================================


  opw_hjoin_unmatched u_unmatched (
      .clk_i               (clk_i),
      .rst_sync_ni         (rst_sync_ni),
      .start_i             (start_q && pass_q == PassUnmatched),
      .job_i               (cmd_q.job),
      .pasid_i             (cmd_q.pasid),
      .chain_base_i        (cmd_q.chain_base),
      .area_base_i         (cmd_q.area_base),
      .area_lines_i        (cmd_q.area_lines),
      .half_buckets_i      (layout_q.half_buckets),
      .overflow_base_i     (layout_q.overflow_base),
      .bitmap_base_i       (layout_q.bitmap_base),
      .meta_line_i         (layout_q.meta_line),
      .kill_i              (kill && pass_q == PassUnmatched),
      .done_o              (unmatched_done),
      .status_o            (unmatched_status),
      .error_addr_o        (unmatched_error_addr),
      .stream_o            (scan_stream),
      .stream_valid_o      (scan_stream_valid),
      .stream_ready_i      (pass_q == PassUnmatched && (long_keys ? fetch_ready : stream_ready_i)),
      .spm_rd_req_o        (scan_rd_req),
      .spm_rd_req_valid_o  (scan_rd_valid),
      .spm_rd_req_ready_i  (spm_rd_req_ready_i[1:0] & {2{pass_q == PassUnmatched}}),
      .spm_rd_rsp_i        (spm_rd_rsp_i[1:0]),
      .spm_rd_rsp_valid_i  (spm_rd_rsp_valid_i[1:0] & {2{pass_q == PassUnmatched}}),
      .chain_rd_req_o      (scan_chain_req),
      .chain_rd_req_valid_o(scan_chain_valid),
      .chain_rd_req_ready_i(chain_rd_req_ready_i && pass_q == PassUnmatched),
      .chain_rd_data_i     (chain_rd_rsp_i.data),
      .chain_rd_error_i    (chain_rd_rsp_i.error),
      .chain_rd_rsp_valid_i(chain_rd_rsp_valid_i && chain_own && pass_q == PassUnmatched),
      .chain_rd_rsp_ready_o(scan_chain_rsp_ready)
  );

  // Long keys leave tuple-store indexes in the table, so the scan output is
  // turned into row IDs before the stream
  opw_hjoin_rowfetch u_rowfetch (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .start_i           (start_q),
      .kill_i            (kill),
      .job_i             (cmd_q.job),
      .base_i            (layout_q.tuple_base),
      .slot_lanes_i      (slot_lanes),
      .in_i              (scan_stream),
      .in_valid_i        (scan_stream_valid && long_keys && pass_q == PassUnmatched),
      .in_ready_o        (fetch_ready),
      .out_o             (fetch_stream),
      .out_valid_o       (fetch_stream_valid),
      .out_ready_i       (stream_ready_i && pass_q == PassUnmatched),
      .error_o           (fetch_error),
      .idle_o            (fetch_idle),
      .spm_rd_req_o      (fetch_rd_req),
      .spm_rd_req_valid_o(fetch_rd_valid),
      .spm_rd_req_ready_i(spm_rd_req_ready_i[3:2] & {2{pass_q == PassUnmatched}}),
      .spm_rd_rsp_i      (spm_rd_rsp_i[3:2]),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid_i[3:2] & {2{pass_q == PassUnmatched}})
  );

  always_comb begin
    stream_o             = probe_stream;
    stream_valid_o       = probe_stream_valid && pass_q == PassProbe;
    chain_rd_req_o       = probe_chain_req;
    chain_rd_req_valid_o = probe_chain_valid && pass_q == PassProbe;
    chain_rd_rsp_ready_o = probe_chain_rsp_ready && pass_q == PassProbe;
    if (pass_q == PassUnmatched) begin
      stream_o             = long_keys ? fetch_stream : scan_stream;
      stream_valid_o       = long_keys ? fetch_stream_valid : scan_stream_valid;
      chain_rd_req_o       = scan_chain_req;
      chain_rd_req_valid_o = scan_chain_valid;
      chain_rd_rsp_ready_o = scan_chain_rsp_ready;
    end
    if (chain_stale) chain_rd_rsp_ready_o = 1'b1;
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  command_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ));

  record_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_i && !rec_ready_o && running |=> rec_valid_i && $stable(
      rec_i
  ));

  area_in_scratchpad :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running |-> 32'(cmd_q.area_base) + 32'(cmd_q.area_lines) <= AreaLimit);

  scan_chain_lines_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_rd_rsp_valid_i && chain_own && pass_q == PassUnmatched |-> chain_rd_rsp_i.last);

  single_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(build_done && probe_done));
`endif

endmodule
