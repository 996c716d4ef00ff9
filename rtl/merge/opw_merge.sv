// =============================================================================
// opw_merge.sv : Thirty-two way merge tree engine
// =============================================================================

module opw_merge
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic                clk_i,
    input  logic                rst_sync_ni,
    input  merge_cmd_t          cmd_i,
    input  logic                cmd_valid_i,
    output logic                cmd_ready_o,
    input  merge_leaf_t         leaf_i,
    input  logic                leaf_valid_i,
    output logic                leaf_ready_o,
    output engine_done_t        done_o,
    output logic                done_valid_o,
    // input sets from the producer (run generation)
    input  set_token_t          in_token_i,
    input  logic                in_token_valid_i,
    output logic                in_token_ready_o,
    output logic                in_free_o,
    // output sets to the consumer (run generation, dst = MergeToSpm)
    output set_token_t          out_token_o,
    output logic                out_token_valid_o,
    input  logic                out_token_ready_i,
    input  logic                out_free_i,
    // scratchpad
    output spm_req_t            spm_rd_req_o,
    output logic                spm_rd_req_valid_o,
    input  logic                spm_rd_req_ready_i,
    input  spm_rsp_t            spm_rd_rsp_i,
    input  logic                spm_rd_rsp_valid_i,
    output spm_req_t            spm_wr_req_o,
    output logic                spm_wr_req_valid_o,
    input  logic                spm_wr_req_ready_i,
    // memory refill through opw_rd (merge pass)
    output rd_bulk_req_t        refill_req_o,
    output logic                refill_req_valid_o,
    input  logic                refill_req_ready_i,
    input  rd_bulk_rsp_t        refill_rsp_i,
    input  logic                refill_rsp_valid_i,
    output logic                refill_rsp_ready_o,
    // record stream to opw_wr (dst = MergeToStream)
    output slot_beat_t   stream_o,
    output logic         stream_valid_o,
    input  logic         stream_ready_i,
    input  job_mask_t    job_kill_next_i,
    // run positions of the emitted records, kept until the next command
    output tree_pos_t    leaf_position_o,
    output merge_ways_t  leaf_ways_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  typedef enum logic [1:0] {
    EngineIdle,
    EngineLoad,
    EngineRun,
    EngineKill
  } engine_state_e;

  typedef enum logic [2:0] {
    BuildWait,
    BuildLeaves,
    BuildClose,
    BuildCompute,
    BuildSend,
    BuildFill,
    BuildDone
  } build_state_e;

  // ===========================================================================
  // Command and engine state
  // ===========================================================================

  engine_state_e engine_q;
  merge_cmd_t    cmd_q;
  logic          alive_q;
  logic          flush_next;
  logic          flush;
  logic          from_memory;
  logic          to_spm;
  logic          long_keys;
  slot_lanes_t   slot_lanes;
  logic          killed;
  job_mask_t     job_kill_i;
  logic          pass_done;
  logic          quiet;

  logic          fetch_busy;
  logic          refill_busy;
  logic          root_busy;
  logic          out_busy;

  assign from_memory = (cmd_q.src == MergeFromMemory);
  assign to_spm      = (cmd_q.dst == MergeToSpm);
  assign long_keys   = (cmd_q.shape.key_bytes > 8'd8);
  assign slot_lanes  = slot_lanes_t'(cmd_q.shape.slot_bytes >> 4);
  assign killed      = job_kill_i[cmd_q.job];

  // Every unit registers the flush at its input, so the wrapper keeps its own
  // copy in step and runs a new pass only after the load flush has passed
  assign cmd_ready_o = alive_q && (engine_q == EngineIdle);
  assign flush_next  = (cmd_valid_i && cmd_ready_o) ||
      ((engine_q == EngineRun) && !killed && job_kill_next_i[cmd_q.job]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_kill_i <= '0;
      flush      <= 1'b0;
    end else begin
      job_kill_i <= job_kill_next_i;
      flush      <= flush_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q  <= 1'b0;
      engine_q <= EngineIdle;
    end else begin
      alive_q <= 1'b1;
      unique case (engine_q)
        EngineIdle: if (cmd_valid_i && cmd_ready_o) engine_q <= EngineLoad;
        EngineLoad: engine_q <= EngineRun;
        EngineRun: begin
          if (killed) engine_q <= EngineKill;
          else if (pass_done) engine_q <= EngineIdle;
        end
        EngineKill: if (quiet) engine_q <= EngineIdle;
        default: engine_q <= EngineIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) cmd_q <= cmd_i;
  end

  logic cmd_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmd_loaded_q <= 1'b0;
    else cmd_loaded_q <= cmd_valid_i && cmd_ready_o;
  end

  // A killed pass ends once every handshake on offer has completed
  assign quiet = !fetch_busy && !refill_req_valid_o && !root_busy && !out_busy && !stream_valid_o &&
      !spm_wr_req_valid_o;

  always_comb begin
    done_o = '0;
    done_o.job = cmd_q.job;
    done_o.status = (engine_q == EngineKill) ? StatusAborted : StatusOk;
    done_valid_o  = ((engine_q == EngineRun) && pass_done && !killed) ||
        ((engine_q == EngineKill) && quiet);
  end

  // ===========================================================================
  // Set builder
  // ===========================================================================

  build_state_e        build_q;
  logic         [ 6:0] build_leaf_q;
  logic         [23:0] lane_base_q;
  logic         [15:0] token_left_q;
  logic                run_last_q;
  logic                pass_last_q;
  logic                set_half_q;
  logic         [15:0] set_count_q;
  merge_leaf_t         leaf_q;
  run_count_t          mem_lanes_q;
  addr_t               mem_start_q;
  logic                fetch_sent_q;
  logic                refill_sent_q;

  leaf_run_t           fetch_run;
  leaf_t               fetch_leaf;
  logic                fetch_run_valid;
  logic                fetch_run_ready;
  mem_run_t            refill_run;
  logic                refill_run_valid;
  logic                refill_run_ready;
  logic                set_info_push;
  logic                set_info_ready;
  set_info_t           set_info_in;

  logic         [15:0] leaf_records;
  logic                token_take;
  logic                leaf_take;
  logic                running;

  assign running = (engine_q == EngineRun) && !killed;
  assign leaf_records = (token_left_q < cmd_q.set_records) ? token_left_q : cmd_q.set_records;

  // Tokens and leaves of a killed pass are taken and dropped
  assign in_token_ready_o = alive_q && (((engine_q == EngineRun) && !from_memory &&
      (build_q == BuildWait)) || (engine_q == EngineKill));
  assign leaf_ready_o = alive_q && (((engine_q == EngineRun) && from_memory &&
      (build_q == BuildWait)) || (engine_q == EngineKill));
  assign token_take = in_token_valid_i && in_token_ready_o && running;
  assign leaf_take = leaf_valid_i && leaf_ready_o && running;

  always_comb begin
    fetch_run        = '0;
    fetch_leaf       = rank_of(leaf_t'(build_leaf_q));
    fetch_run_valid  = 1'b0;
    refill_run       = '0;
    refill_run_valid = 1'b0;
    if (running) begin
      unique case (build_q)
        BuildLeaves: begin
          fetch_run.line = cmd_q.in_base + (set_half_q ? spm_line_t'(cmd_q.in_lines) : '0) +
              spm_line_t'(lane_base_q >> 2);
          fetch_run.first_lane = lane_base_q[1:0];
          fetch_run.lanes = RunWidth'(times_lanes(64'(leaf_records), slot_lanes));
          fetch_run_valid = 1'b1;
        end
        BuildSend: begin
          fetch_leaf            = rank_of(leaf_q.leaf);
          fetch_run.first_lane  = mem_start_q[5:4];
          fetch_run.lanes       = mem_lanes_q;
          fetch_run_valid       = !fetch_sent_q;
          refill_run.line       = mem_start_q[AxiAddrWidth-1:6];
          refill_run.first_lane = mem_start_q[5:4];
          refill_run.lines      = (mem_lanes_q + RunWidth'(mem_start_q[5:4]) + RunWidth'(3)) >> 2;
          refill_run_valid      = !refill_sent_q && (mem_lanes_q != '0);
        end
        BuildFill: fetch_run_valid = (build_leaf_q < 7'(Leaves));
        default:   ;
      endcase
    end
  end

  assign set_info_in.run_last = run_last_q;
  assign set_info_in.pass_last = pass_last_q;
  assign set_info_push = running && (build_q == BuildFill) && (build_leaf_q == 7'(Leaves)) &&
      set_info_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_q       <= BuildWait;
      build_leaf_q  <= '0;
      lane_base_q   <= '0;
      token_left_q  <= '0;
      run_last_q    <= 1'b0;
      pass_last_q   <= 1'b0;
      set_half_q    <= 1'b0;
      set_count_q   <= '0;
      fetch_sent_q  <= 1'b0;
      refill_sent_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      build_leaf_q <= '0;
      lane_base_q <= '0;
      set_half_q <= 1'b0;
      set_count_q <= '0;
      fetch_sent_q <= 1'b0;
      refill_sent_q <= 1'b0;
      run_last_q <= 1'b1;
      pass_last_q <= 1'b1;
      // A merge pass of no sets or no ways still closes one empty set for the eop beat
      build_q <= (cmd_i.src == MergeFromMemory && (cmd_i.sets == '0 || cmd_i.ways == '0)) ?
          BuildFill : BuildWait;
    end else if (running) begin
      unique case (build_q)
        BuildWait: begin
          if (token_take) begin
            token_left_q <= in_token_i.records;
            run_last_q   <= in_token_i.run_last;
            pass_last_q  <= in_token_i.pass_last;
            build_q      <= (in_token_i.records == '0) ? BuildClose : BuildLeaves;
          end
          if (leaf_take) begin
            leaf_q      <= leaf_i;
            run_last_q  <= 1'b1;
            pass_last_q <= (set_count_q + 16'd1 >= cmd_q.sets);
            build_q     <= BuildCompute;
          end
        end
        BuildLeaves: begin
          if (fetch_run_ready) begin
            token_left_q <= token_left_q - leaf_records;
            lane_base_q  <= lane_base_q + 24'(times_lanes(64'(cmd_q.set_records), slot_lanes));
            build_leaf_q <= build_leaf_q + 7'd1;
            if (token_left_q == leaf_records || build_leaf_q == 7'(Leaves - 1)) begin
              build_q <= BuildClose;
            end
          end
        end
        BuildClose: begin
          if (build_leaf_q >= 7'(cmd_q.ways) || build_leaf_q == 7'(Leaves) || run_last_q ||
              pass_last_q) begin
            build_q <= BuildFill;
          end else begin
            build_q <= BuildWait;
          end
        end
        BuildCompute: begin
          mem_start_q <= leaf_q.addr + (times_lanes(leaf_q.skip, slot_lanes) << 4);
          mem_lanes_q <= RunWidth'(times_lanes(leaf_q.records - leaf_q.skip, slot_lanes));
          build_q     <= BuildSend;
        end
        BuildSend: begin
          logic fetch_ok;
          logic refill_ok;
          fetch_ok  = fetch_sent_q || fetch_run_ready;
          refill_ok = refill_sent_q || !refill_run_valid || refill_run_ready;
          if (fetch_ok && refill_ok) begin
            fetch_sent_q  <= 1'b0;
            refill_sent_q <= 1'b0;
            build_leaf_q  <= 7'(leaf_q.leaf) + 7'd1;
            build_q       <= (7'(leaf_q.leaf) + 7'd1 >= 7'(cmd_q.ways)) ? BuildFill : BuildWait;
          end else begin
            if (fetch_run_ready) fetch_sent_q <= 1'b1;
            if (refill_run_valid && refill_run_ready) refill_sent_q <= 1'b1;
          end
        end
        BuildFill: begin
          if (build_leaf_q < 7'(Leaves)) begin
            if (fetch_run_ready) build_leaf_q <= build_leaf_q + 7'd1;
          end else if (set_info_ready) begin
            build_leaf_q <= '0;
            lane_base_q  <= '0;
            set_half_q   <= !set_half_q;
            set_count_q  <= set_count_q + 16'd1;
            build_q      <= pass_last_q ? BuildDone : BuildWait;
          end
        end
        default: ;
      endcase
    end
  end

  // Run addresses are lane aligned, and the refill drains with the fetch
  logic unused_state;
  assign unused_state = ^{mem_start_q[3:0], refill_busy};

  // ===========================================================================
  // Input halves
  // ===========================================================================

  logic [       1:0][Leaves-1:0] half_done_q;
  logic [Leaves-1:0]             run_done;
  logic [Leaves-1:0]             run_done_half;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_done_q <= '0;
      in_free_o   <= 1'b0;
    end else if (flush) begin
      half_done_q <= '0;
      in_free_o   <= 1'b0;
    end else begin
      logic [1:0][Leaves-1:0] done;
      logic                   free;
      done = half_done_q;
      free = 1'b0;
      for (int h = 0; h < 2; h++) begin
        for (int l = 0; l < Leaves; l++) begin
          if (run_done[l] && run_done_half[l] == 1'(h)) done[h][l] = 1'b1;
        end
        if (done[h] == '1) begin
          done[h] = '0;
          free    = !from_memory;
        end
      end
      half_done_q <= done;
      in_free_o   <= free;
    end
  end

  // ===========================================================================
  // Datapath
  // ===========================================================================

  logic        [       Leaves-1:0]                    pool_avail;
  spm_line_t   [       Leaves-1:0]                    pool_line;
  logic                                               pool_pop;
  leaf_t                                              pool_pop_leaf;
  logic                                               store_we;
  leaf_t                                              store_leaf;
  store_line_t                                        store_line;
  beat_t                                              store_data;
  logic        [       Leaves-1:0][              1:0] release_lines;
  burst_t      [       Leaves-1:0]                    leaf_elem;
  logic        [       Leaves-1:0]                    leaf_elem_valid;
  logic        [       Leaves-1:0]                    leaf_elem_ready;
  elem_t       [    RootWidth-1:0]                    root_elem;
  logic        [    RootWidth-1:0]                    root_mask;
  logic                                               root_end;
  logic                                               root_valid;
  logic                                               root_ready;
  logic                                               root_valid_open;
  logic                                               root_ready_open;
  logic                                               leafpos_busy;
  tie_req_t                                           tie_req;
  logic                                               tie_req_valid;
  logic                                               tie_req_ready;
  logic                                               tie_done;
  leaf_t                                              tie_node;
  leaf_t                                              tie_done_node;
  logic                                               tie_a_first;
  code_t                                              tie_code;
  logic        [ LanesPerBeat-1:0]                    store_start_mask;
  logic                                               store_spill;
  logic                                               store_run_first;
  code_t       [ LanesPerBeat-1:0]                    line_codes;
  logic                                               code_read;
  logic        [StoreRowWidth-1:0]                    code_read_even;
  logic        [StoreRowWidth-1:0]                    code_read_odd;
  logic        [    RootWidth-1:0]                    store_read;
  logic        [    RootWidth-1:0][StoreRowWidth-1:0] store_read_even;
  logic        [    RootWidth-1:0][StoreRowWidth-1:0] store_read_odd;
  beat_t       [    RootWidth-1:0]                    store_even_data;
  beat_t       [    RootWidth-1:0]                    store_odd_data;
  pack_item_t                                         item;
  logic                                               item_valid;
  logic                                               item_ready;
  set_info_t                                          set_info;
  logic                                               set_info_valid;
  logic                                               set_info_pop;
  out_beat_t                                          beat;
  logic                                               beat_valid;
  logic                                               beat_ready;
  spm_req_t                                           pool_wr_req;
  logic                                               pool_wr_valid;
  logic                                               pool_wr_ready;
  spm_req_t                                           out_wr_req;
  logic                                               out_wr_valid;
  logic                                               out_wr_ready;
  logic                                               refill_rsp_ready;

  opw_merge_refill #(
      .Cfg(Cfg)
  ) u_refill (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .flush_next_i      (flush_next),
      .job_i             (cmd_q.job),
      .pasid_i           (cmd_q.pasid),
      .pool_base_i       (cmd_q.pool_base),
      .slot_lanes_i      (slot_lanes),
      .run_i             (refill_run),
      .run_leaf_i        (rank_of(leaf_q.leaf)),
      .run_valid_i       (refill_run_valid),
      .run_ready_o       (refill_run_ready),
      .refill_req_o      (refill_req_o),
      .refill_req_valid_o(refill_req_valid_o),
      .refill_req_ready_i(refill_req_ready_i),
      .refill_rsp_i      (refill_rsp_i),
      .refill_rsp_valid_i(refill_rsp_valid_i),
      .refill_rsp_ready_o(refill_rsp_ready),
      .spm_req_o         (pool_wr_req),
      .spm_req_valid_o   (pool_wr_valid),
      .spm_req_ready_i   (pool_wr_ready),
      .pool_avail_o      (pool_avail),
      .pool_line_o       (pool_line),
      .pool_pop_i        (pool_pop),
      .pool_pop_leaf_i   (pool_pop_leaf),
      .busy_o            (refill_busy)
  );

  assign refill_rsp_ready_o = alive_q && refill_rsp_ready;

  opw_merge_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .flush_next_i      (flush_next),
      .from_memory_i     (from_memory),
      .long_keys_i       (long_keys),
      .slot_lanes_i      (slot_lanes),
      .job_i             (cmd_q.job),
      .run_i             (fetch_run),
      .run_leaf_i        (fetch_leaf),
      .run_valid_i       (fetch_run_valid),
      .run_ready_o       (fetch_run_ready),
      .run_done_o        (run_done),
      .run_done_half_o   (run_done_half),
      .pool_avail_i      (pool_avail),
      .pool_line_i       (pool_line),
      .pool_pop_o        (pool_pop),
      .pool_pop_leaf_o   (pool_pop_leaf),
      .spm_req_o         (spm_rd_req_o),
      .spm_req_valid_o   (spm_rd_req_valid_o),
      .spm_req_ready_i   (spm_rd_req_ready_i),
      .spm_rsp_i         (spm_rd_rsp_i),
      .spm_rsp_valid_i   (spm_rd_rsp_valid_i),
      .store_we_o        (store_we),
      .store_leaf_o      (store_leaf),
      .store_line_o      (store_line),
      .store_data_o      (store_data),
      .release_i         (release_lines),
      .store_start_mask_o(store_start_mask),
      .store_spill_o     (store_spill),
      .store_run_first_o (store_run_first),
      .line_codes_i      (line_codes),
      .elem_o            (leaf_elem),
      .elem_valid_o      (leaf_elem_valid),
      .elem_ready_i      (leaf_elem_ready),
      .busy_o            (fetch_busy)
  );

  opw_merge_tree #(
      .Cfg(Cfg)
  ) u_tree (
      .clk_i          (clk_i),
      .rst_sync_ni    (rst_sync_ni),
      .flush_next_i   (flush_next),
      .long_keys_i    (long_keys),
      .leaf_i         (leaf_elem),
      .leaf_valid_i   (leaf_elem_valid),
      .leaf_ready_o   (leaf_elem_ready),
      .root_o         (root_elem),
      .root_mask_o    (root_mask),
      .root_end_o     (root_end),
      .root_valid_o   (root_valid),
      .root_ready_i   (root_ready_open),
      .tie_req_o      (tie_req),
      .tie_req_valid_o(tie_req_valid),
      .tie_req_ready_i(tie_req_ready),
      .tie_node_o     (tie_node),
      .tie_done_i     (tie_done),
      .tie_done_node_i(tie_done_node),
      .tie_a_first_i  (tie_a_first),
      .tie_code_i     (tie_code)
  );

  opw_merge_root #(
      .Cfg(Cfg)
  ) u_root (
      .clk_i           (clk_i),
      .rst_sync_ni     (rst_sync_ni),
      .flush_next_i    (flush_next),
      .slot_lanes_i    (slot_lanes),
      .release_o       (release_lines),
      .code_read_i     (code_read),
      .code_read_even_i(code_read_even),
      .code_read_odd_i (code_read_odd),
      .read_enable_o   (store_read),
      .read_even_o     (store_read_even),
      .read_odd_o      (store_read_odd),
      .read_even_data_i(store_even_data),
      .read_odd_data_i (store_odd_data),
      .narrow_i        (long_keys),
      .elem_i          (root_elem),
      .mask_i          (root_mask),
      .end_i           (root_end),
      .elem_valid_i    (root_valid_open),
      .elem_ready_o    (root_ready),
      .tie_req_i       (tie_req),
      .tie_req_valid_i (tie_req_valid),
      .tie_node_i      (tie_node),
      .tie_req_ready_o (tie_req_ready),
      .tie_done_o      (tie_done),
      .tie_done_node_o (tie_done_node),
      .tie_a_first_o   (tie_a_first),
      .tie_code_o      (tie_code),
      .item_o          (item),
      .item_valid_o    (item_valid),
      .item_ready_i    (item_ready),
      .busy_o          (root_busy)
  );

  opw_merge_lcode #(
      .Cfg(Cfg)
  ) u_lcode (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .flush_next_i      (flush_next),
      .slot_lanes_i      (slot_lanes),
      .narrow_i          (long_keys),
      .store_we_i        (store_we),
      .store_leaf_i      (store_leaf),
      .store_line_i      (store_line),
      .store_data_i      (store_data),
      .store_start_mask_i(store_start_mask),
      .store_spill_i     (store_spill),
      .store_run_first_i (store_run_first),
      .line_read_o       (code_read),
      .line_even_o       (code_read_even),
      .line_odd_o        (code_read_odd),
      .line_even_data_i  (store_even_data[3]),
      .line_odd_data_i   (store_odd_data[3]),
      .line_codes_o      (line_codes)
  );

  // ===========================================================================
  // Run positions
  // ===========================================================================

  // The root waits while the region capacity is divided out at the start of
  // a counted pass, which is well inside the first refill latency
  assign root_valid_open = root_valid && !leafpos_busy;
  assign root_ready_open = root_ready && !leafpos_busy;

  opw_merge_leafpos #(
      .Cfg(Cfg)
  ) u_leafpos (
      .clk_i           (clk_i),
      .rst_sync_ni     (rst_sync_ni),
      .load_i          (cmd_loaded_q),
      .track_i         (cmd_q.positions && from_memory && !to_spm),
      .region_bytes_i  (cmd_q.limit_bytes),
      .record_bytes_i  (cmd_q.rec_bytes),
      .skip_records_i  (cmd_q.skip),
      .leaf_set_i      (leaf_take),
      .leaf_set_run_i  (leaf_i.leaf),
      .leaf_set_start_i(leaf_pos_t'(leaf_i.skip)),
      .elem_i          (root_elem),
      .mask_i          (root_mask),
      .take_i          (root_valid_open && root_ready_open && !root_end),
      .busy_o          (leafpos_busy),
      .position_o      (leaf_position_o)
  );

  assign leaf_ways_o = cmd_q.ways;

  // Leaf storage, one copy a root read port
  for (genvar c = 0; c < RootWidth; c++) begin : g_store
    opw_merge_store #(
        .Cfg(Cfg)
    ) u_store (
        .clk_i      (clk_i),
        .rst_sync_ni(rst_sync_ni),
        .we_i       (store_we),
        .leaf_i     (store_leaf),
        .line_i     (store_line),
        .data_i     (store_data),
        .re_i       (store_read[c]),
        .read_even_i(store_read_even[c]),
        .read_odd_i (store_read_odd[c]),
        .even_o     (store_even_data[c]),
        .odd_o      (store_odd_data[c])
    );
  end

  // The set builder pushes only with room, so occupancy is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (set_info_t),
      .Depth(4)
  ) u_set_info (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_data_i  (set_info_in),
      .in_valid_i (set_info_push),
      .in_ready_o (set_info_ready),
      .out_data_o (set_info),
      .out_valid_o(set_info_valid),
      .out_ready_i(set_info_pop),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  opw_merge_pack #(
      .Cfg(Cfg)
  ) u_pack (
      .clk_i           (clk_i),
      .rst_sync_ni     (rst_sync_ni),
      .flush_next_i    (flush_next),
      .item_i          (item),
      .item_valid_i    (item_valid),
      .item_ready_o    (item_ready),
      .set_info_i      (set_info),
      .set_info_valid_i(set_info_valid),
      .set_info_pop_o  (set_info_pop),
      .beat_o          (beat),
      .beat_valid_o    (beat_valid),
      .beat_ready_i    (beat_ready)
  );

  opw_merge_out #(
      .Cfg(Cfg)
  ) u_out (
      .clk_i          (clk_i),
      .rst_sync_ni    (rst_sync_ni),
      .flush_next_i   (flush_next),
      .to_spm_i       (to_spm),
      .slot_lanes_i   (slot_lanes),
      .job_i          (cmd_q.job),
      .out_base_i     (cmd_q.out_base),
      .out_lines_i    (cmd_q.out_lines),
      .beat_i         (beat),
      .beat_valid_i   (beat_valid),
      .beat_ready_o   (beat_ready),
      .stream_o       (stream_o),
      .stream_valid_o (stream_valid_o),
      .stream_ready_i (stream_ready_i),
      .spm_req_o      (out_wr_req),
      .spm_req_valid_o(out_wr_valid),
      .spm_req_ready_i(out_wr_ready),
      .token_o        (out_token_o),
      .token_valid_o  (out_token_valid_o),
      .token_ready_i  (out_token_ready_i),
      .free_i         (out_free_i),
      .pass_done_o    (pass_done),
      .busy_o         (out_busy)
  );

  // Block writes go ahead of pool refills on the shared write port. A write
  // that was offered and refused is held in a register and offered until it
  // is taken, because the scratchpad requires a waiting request to stay
  // unchanged, even when its source moves on or is flushed by a kill.
  spm_req_t write_held_q;
  logic     write_holds_q;
  logic     write_from_pool_q;
  logic     pool_grant;

  assign pool_grant = !write_holds_q && pool_wr_valid && !out_wr_valid;
  assign spm_wr_req_o = write_holds_q ? write_held_q : (out_wr_valid ? out_wr_req : pool_wr_req);
  assign spm_wr_req_valid_o = write_holds_q || out_wr_valid || pool_wr_valid;
  assign out_wr_ready       = write_holds_q ? spm_wr_req_ready_i && !write_from_pool_q && out_wr_valid
                                            : spm_wr_req_ready_i && out_wr_valid;
  assign pool_wr_ready      = write_holds_q ? spm_wr_req_ready_i && write_from_pool_q && pool_wr_valid
                                            : spm_wr_req_ready_i && pool_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_holds_q     <= 1'b0;
      write_from_pool_q <= 1'b0;
    end else if (write_holds_q) begin
      if (spm_wr_req_ready_i) write_holds_q <= 1'b0;
    end else if (spm_wr_req_valid_o && !spm_wr_req_ready_i) begin
      write_holds_q     <= 1'b1;
      write_from_pool_q <= pool_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!write_holds_q) write_held_q <= spm_wr_req_o;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  leaves_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(Cfg.MergeLeaves) == Leaves);

  stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_valid_o && !stream_ready_i |=> stream_valid_o && $stable(
      stream_o
  ));

  spm_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_wr_req_valid_o && !spm_wr_req_ready_i |=> spm_wr_req_valid_o && $stable(
      spm_wr_req_o
  ));

  cmd_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_ready_o |-> engine_q == EngineIdle);

  slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      engine_q == EngineRun |-> slot_lanes >= 3'd1 && slot_lanes <= 3'(SlotLanes));
`endif

endmodule
