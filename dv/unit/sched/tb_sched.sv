// =============================================================================
// tb_sched.sv : Scheduler unit testbench with engine models
// =============================================================================

module tb_sched;
  import opw_pkg::*;

  localparam int unsigned Watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // DUT ports
  // ===========================================================================

  launch_t                         launch;
  logic                            launch_valid;
  logic                            launch_ready;
  retire_t                         retire;
  logic                            retire_valid;
  logic                            retire_ready;
  queue_id_t                       abort_queue;
  status_e                         abort_code;
  logic                            abort_valid;
  logic                            abort_ready;
  job_mask_t                       job_kill;
  rd_ctrl_req_t                    rd_req;
  logic                            rd_req_valid;
  logic                            rd_req_ready;
  rd_ctrl_rsp_t                    rd_rsp;
  logic                            rd_rsp_valid;
  logic                            rd_rsp_ready;
  scan_cmd_t                       scan_cmd;
  logic                            scan_cmd_valid;
  logic                            scan_cmd_ready;
  engine_done_t                    scan_done;
  logic                            scan_done_valid;
  job_err_t                        rd_err;
  logic                            rd_err_valid;
  logic                            rd_err_ready;
  job_err_t                        wr_err;
  logic                            wr_err_valid;
  logic                            wr_err_ready;
  job_err_t                        spm_err;
  logic                            spm_err_valid;
  logic                            spm_err_ready;
  norm_cmd_t                       norm_cmd;
  logic                            norm_cmd_valid;
  logic                            norm_cmd_ready;
  engine_done_t                    norm_done;
  logic                            norm_done_valid;
  bsort_cmd_t                      bsort_cmd;
  logic                            bsort_cmd_valid;
  logic                            bsort_cmd_ready;
  engine_done_t                    bsort_done;
  logic                            bsort_done_valid;
  merge_cmd_t     [           1:0] merge_cmd;
  logic           [           1:0] merge_cmd_valid;
  logic           [           1:0] merge_cmd_ready;
  merge_leaf_t    [           1:0] merge_leaf;
  logic           [           1:0] merge_leaf_valid;
  logic           [           1:0] merge_leaf_ready;
  engine_done_t   [           1:0] merge_done;
  logic           [           1:0] merge_done_valid;
  stream_cfg_t    [NumStreams-1:0] stream_cfg;
  logic           [NumStreams-1:0] stream_cfg_valid;
  stream_status_t [NumStreams-1:0] stream_status;
  wr_ctrl_req_t                    wr_req;
  logic                            wr_req_valid;
  logic                            wr_req_ready;
  wr_ctrl_rsp_t                    wr_rsp;
  logic                            wr_rsp_valid;
  logic                            wr_rsp_ready;
  cmpl_req_t                       cmpl_req;
  logic                            cmpl_req_valid;
  logic                            cmpl_req_ready;
  cmpl_rsp_t                       cmpl_rsp;
  logic                            cmpl_rsp_valid;
  job_mask_t                       wr_busy;
  job_mask_t                       rd_busy;
  filt_cmd_t                       filt_cmd;
  logic                            filt_cmd_valid;
  logic                            filt_cmd_ready;
  engine_done_t                    filt_done;
  logic                            filt_done_valid;
  rd_ctrl_req_t                    filt_rd_req;
  logic                            filt_rd_req_valid;
  logic                            filt_rd_req_ready;
  rd_ctrl_rsp_t                    filt_rd_rsp;
  logic                            filt_rd_rsp_valid;
  logic                            filt_rd_rsp_ready;
  rec_dest_e                       rec_dest;
  part_cmd_t                       part_cmd;
  logic                            part_cmd_valid;
  logic                            part_cmd_ready;
  part_done_t                      part_done;
  logic                            part_done_valid;
  hjoin_cmd_t                      hjoin_cmd;
  logic                            hjoin_cmd_valid;
  logic                            hjoin_cmd_ready;
  engine_done_t                    hjoin_done;
  logic                            hjoin_done_valid;

  opw_sched #(
      .Cfg(OpwDefaultCfg)
  ) dut (
      .clk_i              (clk),
      .rst_sync_ni        (rst_n),
      .launch_i           (launch),
      .launch_valid_i     (launch_valid),
      .launch_ready_o     (launch_ready),
      .retire_o           (retire),
      .retire_valid_o     (retire_valid),
      .retire_ready_i     (retire_ready),
      .abort_queue_i      (abort_queue),
      .abort_code_i       (abort_code),
      .abort_valid_i      (abort_valid),
      .abort_ready_o      (abort_ready),
      .job_kill_o         (job_kill),
      .rd_req_o           (rd_req),
      .rd_req_valid_o     (rd_req_valid),
      .rd_req_ready_i     (rd_req_ready),
      .rd_rsp_i           (rd_rsp),
      .rd_rsp_valid_i     (rd_rsp_valid),
      .rd_rsp_ready_o     (rd_rsp_ready),
      .scan_cmd_o         (scan_cmd),
      .scan_cmd_valid_o   (scan_cmd_valid),
      .scan_cmd_ready_i   (scan_cmd_ready),
      .scan_done_i        (scan_done),
      .scan_done_valid_i  (scan_done_valid),
      .rd_err_i           (rd_err),
      .rd_err_valid_i     (rd_err_valid),
      .rd_err_ready_o     (rd_err_ready),
      .wr_err_i           (wr_err),
      .wr_err_valid_i     (wr_err_valid),
      .wr_err_ready_o     (wr_err_ready),
      .spm_err_i          (spm_err),
      .spm_err_valid_i    (spm_err_valid),
      .spm_err_ready_o    (spm_err_ready),
      .norm_cmd_o         (norm_cmd),
      .norm_cmd_valid_o   (norm_cmd_valid),
      .norm_cmd_ready_i   (norm_cmd_ready),
      .norm_done_i        (norm_done),
      .norm_done_valid_i  (norm_done_valid),
      .bsort_cmd_o        (bsort_cmd),
      .bsort_cmd_valid_o  (bsort_cmd_valid),
      .bsort_cmd_ready_i  (bsort_cmd_ready),
      .bsort_done_i       (bsort_done),
      .bsort_done_valid_i (bsort_done_valid),
      .filt_cmd_o         (filt_cmd),
      .filt_cmd_valid_o   (filt_cmd_valid),
      .filt_cmd_ready_i   (filt_cmd_ready),
      .filt_done_i        (filt_done),
      .filt_done_valid_i  (filt_done_valid),
      .filt_rd_req_i      (filt_rd_req),
      .filt_rd_req_valid_i(filt_rd_req_valid),
      .filt_rd_req_ready_o(filt_rd_req_ready),
      .filt_rd_rsp_o      (filt_rd_rsp),
      .filt_rd_rsp_valid_o(filt_rd_rsp_valid),
      .filt_rd_rsp_ready_i(filt_rd_rsp_ready),
      .rec_dest_o         (rec_dest),
      .part_cmd_o         (part_cmd),
      .part_cmd_valid_o   (part_cmd_valid),
      .part_cmd_ready_i   (part_cmd_ready),
      .part_done_i        (part_done),
      .part_done_valid_i  (part_done_valid),
      .hjoin_cmd_o        (hjoin_cmd),
      .hjoin_cmd_valid_o  (hjoin_cmd_valid),
      .hjoin_cmd_ready_i  (hjoin_cmd_ready),
      .hjoin_done_i       (hjoin_done),
      .hjoin_done_valid_i (hjoin_done_valid),
      .hjoin_done_addr_i  ('0),
      .merge_cmd_o        (merge_cmd),
      .merge_cmd_valid_o  (merge_cmd_valid),
      .merge_cmd_ready_i  (merge_cmd_ready),
      .merge_leaf_o       (merge_leaf),
      .merge_leaf_valid_o (merge_leaf_valid),
      .merge_leaf_ready_i (merge_leaf_ready),
      .merge_done_i       (merge_done),
      .merge_done_valid_i (merge_done_valid),
      .leaf_position_i    (leaf_position),
      .leaf_ways_i        (leaf_ways),
      .stream_cfg_o       (stream_cfg),
      .stream_cfg_valid_o (stream_cfg_valid),
      .stream_status_i    (stream_status),
      .wr_req_o           (wr_req),
      .wr_req_valid_o     (wr_req_valid),
      .wr_req_ready_i     (wr_req_ready),
      .wr_rsp_i           (wr_rsp),
      .wr_rsp_valid_i     (wr_rsp_valid),
      .wr_rsp_ready_o     (wr_rsp_ready),
      .cmpl_req_o         (cmpl_req),
      .cmpl_req_valid_o   (cmpl_req_valid),
      .cmpl_req_ready_i   (cmpl_req_ready),
      .cmpl_rsp_i         (cmpl_rsp),
      .cmpl_rsp_valid_i   (cmpl_rsp_valid),
      .wr_busy_i          (wr_busy),
      .rd_busy_i          (rd_busy)
  );

  // ===========================================================================
  // Host memory (descriptors and continuations), 64-byte beats by address
  // ===========================================================================

  beat_t memory[longint unsigned];
  longint unsigned error_addr_lo = '1;
  longint unsigned error_addr_hi = '0;
  longint unsigned cmpl_error_addr = '1;

  function automatic beat_t mem_read(longint unsigned addr);
    if (memory.exists(addr >> 6)) return memory[addr>>6];
    return '0;
  endfunction

  // Control reads: one request at a time, random latency
  typedef struct {
    rd_ctrl_req_t req;
    int           delay;
  } rd_pending_t;

  rd_pending_t rd_queue [$];
  int unsigned rd_beat;
  int unsigned seed = 1;

  always_ff @(posedge clk) rd_req_ready <= rst_n && ($urandom % 3 != 0);

  always_ff @(posedge clk) begin
    if (rd_req_valid && rd_req_ready) begin
      rd_pending_t entry;
      entry.req   = rd_req;
      entry.delay = 5 + ($urandom % 20);
      rd_queue.push_back(entry);
      if (rd_req.addr[11:0] + {rd_req.beats, 6'd0} > 13'h1000) begin
        $display("ERROR: control read crosses a page at %h", rd_req.addr);
        errors++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_rsp_valid <= 1'b0;
      rd_beat      <= 0;
      rd_queue.delete();
    end else begin
      if (rd_rsp_valid && rd_rsp_ready) rd_rsp_valid <= 1'b0;
      if (rd_queue.size() != 0 && (!rd_rsp_valid || rd_rsp_ready)) begin
        if (rd_queue[0].delay > 0) begin
          rd_queue[0].delay--;
        end else if ($urandom % 4 != 0) begin
          longint unsigned addr;
          addr = rd_queue[0].req.addr + 64 * rd_beat;
          rd_rsp_valid <= 1'b1;
          rd_rsp.data  <= mem_read(addr);
          rd_rsp.tag   <= rd_queue[0].req.tag;
          rd_rsp.error <= (addr >= error_addr_lo && addr < error_addr_hi);
          rd_rsp.last  <= (rd_beat + 1 == rd_queue[0].req.beats);
          if (rd_beat + 1 == rd_queue[0].req.beats) begin
            rd_beat <= 0;
            void'(rd_queue.pop_front());
          end else begin
            rd_beat <= rd_beat + 1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Engine models: accept a command, report done after a delay
  // ===========================================================================

  int           errors = 0;
  int           checks = 0;

  scan_cmd_t    scan_log       [$];
  norm_cmd_t    norm_log       [$];
  bsort_cmd_t   bsort_log      [$];
  merge_cmd_t   merge_log      [2] [$];
  merge_leaf_t  leaf_log       [2] [$];
  merge_leaf_t  leaf_all       [$];
  stream_cfg_t  stream_log     [2] [$];
  wr_ctrl_req_t wr_log         [$];
  cmpl_req_t    cmpl_log       [$];
  retire_t      retire_log     [$];
  longint       merge_cmd_cycle[2] [$];

  longint       cycle = 0;
  always_ff @(posedge clk) cycle <= cycle + 1;

  // Front end: each engine reports done some cycles after taking its command
  filt_cmd_t       filt_log                                       [$];
  part_cmd_t       part_log                                       [$];
  hjoin_cmd_t      hjoin_log                                      [$];
  rec_dest_e       dest_log                                       [$];
  logic            front_hold;  // test hook: engines never finish
  status_e         filt_check_status = StatusOk;
  longint unsigned part_required = 0;

  typedef struct {
    logic    busy;
    job_id_t job;
    int      timer;
    logic    check;
  } engine_t;

  engine_t scan_engine, norm_engine, bsort_engine, filt_engine, part_engine, hjoin_engine;

  function automatic logic engine_due(engine_t engine, int delay);
    return engine.busy && !front_hold &&
        (engine.timer >= delay || job_kill[engine.job] && engine.timer > 3);
  endfunction

  always_ff @(posedge clk) begin
    scan_cmd_ready   <= rst_n && !scan_engine.busy && ($urandom % 3 != 0);
    norm_cmd_ready   <= rst_n && !norm_engine.busy && ($urandom % 3 != 0);
    bsort_cmd_ready  <= rst_n && !bsort_engine.busy && ($urandom % 3 != 0);
    filt_cmd_ready   <= rst_n && !filt_engine.busy && ($urandom % 3 != 0);
    part_cmd_ready   <= rst_n && !part_engine.busy && ($urandom % 3 != 0);
    hjoin_cmd_ready  <= rst_n && !hjoin_engine.busy && ($urandom % 3 != 0);
    scan_done_valid  <= 1'b0;
    norm_done_valid  <= 1'b0;
    bsort_done_valid <= 1'b0;
    filt_done_valid  <= 1'b0;
    part_done_valid  <= 1'b0;
    hjoin_done_valid <= 1'b0;
    if (!rst_n) begin
      scan_engine.busy  <= 1'b0;
      norm_engine.busy  <= 1'b0;
      bsort_engine.busy <= 1'b0;
      filt_engine.busy  <= 1'b0;
      part_engine.busy  <= 1'b0;
      hjoin_engine.busy <= 1'b0;
    end else begin
      if (scan_engine.busy) scan_engine.timer <= scan_engine.timer + 1;
      if (norm_engine.busy) norm_engine.timer <= norm_engine.timer + 1;
      if (bsort_engine.busy) bsort_engine.timer <= bsort_engine.timer + 1;
      if (filt_engine.busy) filt_engine.timer <= filt_engine.timer + 1;
      if (part_engine.busy) part_engine.timer <= part_engine.timer + 1;
      if (hjoin_engine.busy) hjoin_engine.timer <= hjoin_engine.timer + 1;
      if (scan_cmd_valid && scan_cmd_ready) begin
        scan_log.push_back(scan_cmd);
        dest_log.push_back(rec_dest);
        scan_engine <= '{busy: 1'b1, job: scan_cmd.job, timer: 0, check: 1'b0};
      end
      if (norm_cmd_valid && norm_cmd_ready) begin
        norm_log.push_back(norm_cmd);
        norm_engine <= '{busy: 1'b1, job: norm_cmd.job, timer: 0, check: 1'b0};
      end
      if (bsort_cmd_valid && bsort_cmd_ready) begin
        bsort_log.push_back(bsort_cmd);
        bsort_engine <= '{busy: 1'b1, job: bsort_cmd.job, timer: 0, check: 1'b0};
      end
      if (filt_cmd_valid && filt_cmd_ready) begin
        filt_log.push_back(filt_cmd);
        filt_engine <= '{busy: 1'b1, job: filt_cmd.job, timer: 0, check: filt_cmd.check_only};
      end
      if (part_cmd_valid && part_cmd_ready) begin
        part_log.push_back(part_cmd);
        part_engine <= '{busy: 1'b1, job: part_cmd.job, timer: 0, check: part_cmd.scatter};
      end
      if (hjoin_cmd_valid && hjoin_cmd_ready) begin
        hjoin_log.push_back(hjoin_cmd);
        hjoin_engine <= '{busy: 1'b1, job: hjoin_cmd.job, timer: 0, check: 1'b0};
      end
      if (engine_due(scan_engine, 30)) begin
        scan_done_valid  <= 1'b1;
        scan_done        <= '{job: scan_engine.job, status: StatusOk};
        scan_engine.busy <= 1'b0;
      end
      if (engine_due(norm_engine, 30)) begin
        norm_done_valid  <= 1'b1;
        norm_done        <= '{job: norm_engine.job, status: StatusOk};
        norm_engine.busy <= 1'b0;
      end
      if (engine_due(bsort_engine, 30)) begin
        bsort_done_valid  <= 1'b1;
        bsort_done        <= '{job: bsort_engine.job, status: StatusOk};
        bsort_engine.busy <= 1'b0;
      end
      if (engine_due(filt_engine, filt_engine.check ? 12 : 31) && filt_read_done) begin
        filt_done_valid <= 1'b1;
        filt_done <= '{
            job: filt_engine.job,
            status: filt_engine.check ? filt_check_status : StatusOk
        };
        filt_engine.busy <= 1'b0;
      end
      if (engine_due(part_engine, 33)) begin
        part_done_valid <= 1'b1;
        part_done <= '{
            job: part_engine.job,
            status: StatusOk,
            records: total_rows[part_engine.job],
            required_bytes: part_required
        };
        part_engine.busy <= 1'b0;
      end
      if (engine_due(hjoin_engine, 35)) begin
        hjoin_done_valid  <= 1'b1;
        hjoin_done        <= '{job: hjoin_engine.job, status: StatusOk};
        hjoin_engine.busy <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Engine hand-over after a kill
  // ===========================================================================

  // Every engine registers the kill at its input, so a command of another job
  // must reach an engine no earlier than two cycles after the kill of the
  // engine's last job rose. Engines 6 and 7 are the merge trees.
  localparam int unsigned Engines = 8;

  longint                   kill_rise        [MaxJobs];
  job_mask_t                kill_seen_q;
  logic      [Engines-1:0]  engine_take;
  job_id_t                  engine_next      [Engines];
  job_id_t                  engine_last_q    [Engines];
  longint                   engine_since_q   [Engines];
  logic      [Engines-1:0]  engine_owned_q;
  int                       handovers_killed = 0;

  always_comb begin
    engine_take    = {merge_cmd_valid & merge_cmd_ready, hjoin_cmd_valid && hjoin_cmd_ready,
                      part_cmd_valid && part_cmd_ready, filt_cmd_valid && filt_cmd_ready,
                      bsort_cmd_valid && bsort_cmd_ready, norm_cmd_valid && norm_cmd_ready,
                      scan_cmd_valid && scan_cmd_ready};
    engine_next[0] = scan_cmd.job;
    engine_next[1] = norm_cmd.job;
    engine_next[2] = bsort_cmd.job;
    engine_next[3] = filt_cmd.job;
    engine_next[4] = part_cmd.job;
    engine_next[5] = hjoin_cmd.job;
    engine_next[6] = merge_cmd[0].job;
    engine_next[7] = merge_cmd[1].job;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_seen_q    <= '0;
      engine_owned_q <= '0;
      for (int j = 0; j < MaxJobs; j++) kill_rise[j] <= -1;
    end else begin
      kill_seen_q <= job_kill;
      for (int j = 0; j < MaxJobs; j++) begin
        if (job_kill[j] && !kill_seen_q[j]) kill_rise[j] <= cycle;
      end
      for (int e = 0; e < Engines; e++) begin
        if (engine_take[e]) begin
          job_id_t last;
          longint  rise;
          last = engine_last_q[e];
          rise = (job_kill[last] && !kill_seen_q[last]) ? cycle : kill_rise[last];
          if (engine_owned_q[e] && engine_next[e] != last && rise >= engine_since_q[e]) begin
            handovers_killed++;
            if (cycle < rise + 2) begin
              $display("ERROR: engine %0d goes to job %0d %0d cycles after the kill of job %0d",
                       e, engine_next[e], cycle - rise, last);
              errors++;
            end
          end
          engine_owned_q[e] <= 1'b1;
          engine_last_q[e]  <= engine_next[e];
          engine_since_q[e] <= cycle;
        end
      end
    end
  end

  // A check reads the first beat of the program through the shared client
  logic filt_read_done;
  int   filt_reads = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filt_rd_req_valid <= 1'b0;
      filt_read_done    <= 1'b0;
      filt_rd_rsp_ready <= 1'b0;
    end else begin
      filt_rd_rsp_ready <= ($urandom % 4 != 0);
      if (filt_cmd_valid && filt_cmd_ready) begin
        filt_read_done <= !filt_cmd.check_only;
        if (filt_cmd.check_only) begin
          filt_rd_req_valid <= 1'b1;
          filt_rd_req <= '{
              addr: filt_cmd.program_addr,
              beats: 5'd1,
              pasid: filt_cmd.pasid,
              job: filt_cmd.job,
              tag: 6'h0A
          };
        end
      end
      if (filt_rd_req_valid && filt_rd_req_ready) filt_rd_req_valid <= 1'b0;
      if (filt_rd_rsp_valid && filt_rd_rsp_ready) begin
        filt_reads++;
        filt_read_done <= 1'b1;
        if (filt_rd_rsp.tag != 6'h0A || !filt_rd_rsp.last || filt_rd_rsp.data != mem_read(
                filt_log[$].program_addr
            )) begin
          $display("ERROR: filter program read returned wrong data or tag");
          errors++;
        end
      end
    end
  end

  // Merge trees and their streams. A merge from memory takes every leaf of
  // every set, then finishes; the stream reports what was written.
  typedef struct {
    logic       active;
    merge_cmd_t cmd;
    int         leaves_left;
    int         timer;
  } tree_t;

  tree_t tree[2];

  // Run positions as a tree reports them. The model tree emits the runs of a
  // set one after the other, leaf 0 first.
  tree_pos_t [1:0] leaf_position;
  merge_ways_t [1:0] leaf_ways;
  longint unsigned run_records[2][MaxMergeWays];
  longint unsigned run_start[2][MaxMergeWays];
  stream_cfg_t scfg[2];
  logic [1:0] stream_active;
  int stream_timer[2];
  longint unsigned total_rows[job_id_t];  // rows of the job's table
  int busy_hold[job_id_t];  // cycles wr_busy stays up after a pass

  for (genvar t = 0; t < 2; t++) begin : g_tree
    always_ff @(posedge clk) begin
      merge_cmd_ready[t] <= rst_n && !tree[t].active && ($urandom % 2 == 0);
      merge_leaf_ready[t] <= rst_n && tree[t].active && !(merge_leaf_valid[t] && merge_leaf_ready[t] && tree[t].leaves_left == 1) && ($urandom % 4 != 0);
      merge_done_valid[t] <= 1'b0;
      if (!rst_n) begin
        tree[t].active <= 1'b0;
      end else begin
        if (merge_cmd_valid[t] && merge_cmd_ready[t]) begin
          merge_log[t].push_back(merge_cmd[t]);
          merge_cmd_cycle[t].push_back(cycle);
          tree[t].active <= 1'b1;
          tree[t].cmd <= merge_cmd[t];
          tree[t].leaves_left <= (merge_cmd[t].src == MergeFromMemory) ?
              int'(merge_cmd[t].ways) * int'(merge_cmd[t].sets) : 0;
          tree[t].timer <= 0;
          leaf_ways[t] <= merge_cmd[t].ways;
          for (int l = 0; l < MaxMergeWays; l++) begin
            run_records[t][l] = 0;
            run_start[t][l]   = 0;
          end
        end
        if (merge_leaf_valid[t] && merge_leaf_ready[t]) begin
          run_records[t][merge_leaf[t].leaf] = merge_leaf[t].records;
          run_start[t][merge_leaf[t].leaf]   = merge_leaf[t].skip;
          leaf_log[t].push_back(merge_leaf[t]);
          leaf_all.push_back(merge_leaf[t]);
          tree[t].leaves_left <= tree[t].leaves_left - 1;
        end
        if (tree[t].active && tree[t].leaves_left == 0) begin
          tree[t].timer <= tree[t].timer + 1;
          if (tree[t].timer == 40 + 7 * t || job_kill[tree[t].cmd.job] && tree[t].timer > 2) begin
            merge_done_valid[t] <= 1'b1;
            merge_done[t]       <= '{job: tree[t].cmd.job, status: StatusOk};
            tree[t].active      <= 1'b0;
          end
        end
      end
    end

    // Stream: done some cycles after the tree feeding it finished
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stream_active[t] <= 1'b0;
        stream_status[t] <= '0;
      end else begin
        if (stream_cfg_valid[t]) begin
          stream_log[t].push_back(stream_cfg[t]);
          scfg[t]          <= stream_cfg[t];
          stream_active[t] <= 1'b1;
          stream_timer[t]  <= 0;
          stream_status[t] <= '0;
        end else if (stream_active[t] && !tree[t].active && !merge_cmd_valid[t]) begin
          stream_timer[t] <= stream_timer[t] + 1;
          if (stream_timer[t] == 10) begin
            longint unsigned rows, fit, room, taken;
            rows = total_rows[scfg[t].job];
            if (tree[t].cmd.src == MergeFromMemory && scfg[t].compact) begin
              rows = 0;
              for (int l = 0; l < MaxMergeWays; l++) rows += run_records[t][l] - run_start[t][l];
            end
            if (scfg[t].compact) begin
              room = rows - scfg[t].skip_records;
              fit  = scfg[t].limit_bytes / scfg[t].out_bytes;
              stream_status[t].full <= (room > fit);
              rows = (room > fit) ? fit : room;
              stream_status[t].bytes <= rows * scfg[t].out_bytes;

              // Positions after the records dropped and written, in run order
              taken = scfg[t].skip_records + rows;
              for (int l = 0; l < MaxMergeWays; l++) begin
                longint unsigned left;
                left = run_records[t][l] - run_start[t][l];
                leaf_position[t][l] <= leaf_pos_t'(run_start[t][l] + ((taken < left) ? taken : left));
                taken -= (taken < left) ? taken : left;
              end
            end else begin
              stream_status[t].bytes <= rows * scfg[t].shape.slot_bytes;
            end
            stream_status[t].rows <= rows;
            stream_status[t].done <= 1'b1;
            stream_active[t]      <= 1'b0;
          end
        end
      end
    end
  end

  // Join stream: the probe or unmatched pass emits the test's record count
  longint unsigned probe_records = 0;
  longint unsigned unmatched_records = 0;
  stream_cfg_t     join_cfg;
  logic            join_active;
  int              join_timer;
  stream_cfg_t     join_log              [$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      join_active      <= 1'b0;
      stream_status[2] <= '0;
    end else if (stream_cfg_valid[2]) begin
      join_log.push_back(stream_cfg[2]);
      join_cfg         <= stream_cfg[2];
      join_active      <= 1'b1;
      join_timer       <= 0;
      stream_status[2] <= '0;
    end else if (join_active && !hjoin_engine.busy && !hjoin_cmd_valid) begin
      join_timer <= join_timer + 1;
      if (join_timer == 10) begin
        longint unsigned total, room, fit, rows;
        total = (hjoin_log[$].phase == HjoinUnmatched) ? unmatched_records : probe_records;
        room  = (join_cfg.skip_records >= total) ? 0 : total - join_cfg.skip_records;
        fit   = join_cfg.limit_bytes / join_cfg.out_bytes;
        rows  = (room > fit) ? fit : room;
        stream_status[2].full  <= (room > fit);
        stream_status[2].rows  <= rows;
        stream_status[2].bytes <= rows * join_cfg.out_bytes;
        stream_status[2].done  <= 1'b1;
        join_active            <= 1'b0;
      end
    end
  end

  assign stream_status[3] = '0;

  // Write busy: raised while a stream of the job runs and for a while after.
  // write_tail keeps it up longer without reads, as B responses that return
  // late after the last beat of every read.
  int busy_timer[16];
  int tail_timer[16];
  int write_tail = 0;
  always_ff @(posedge clk) begin
    for (int j = 0; j < 16; j++) begin
      logic streaming;
      streaming = 1'b0;
      for (int t = 0; t < 2; t++) begin
        if (stream_active[t] && scfg[t].job == job_id_t'(j)) streaming = 1'b1;
      end
      if (join_active && join_cfg.job == job_id_t'(j)) streaming = 1'b1;
      if (hjoin_engine.busy && hjoin_engine.job == job_id_t'(j)) streaming = 1'b1;
      if (part_engine.busy && part_engine.check && part_engine.job == job_id_t'(j)) begin
        streaming = 1'b1;
      end
      if (!rst_n) begin
        busy_timer[j] <= 0;
        tail_timer[j] <= 0;
      end else if (streaming) begin
        busy_timer[j] <= busy_hold.exists(job_id_t'(j)) ? busy_hold[job_id_t'(j)] : 0;
        tail_timer[j] <= write_tail;
      end else begin
        if (busy_timer[j] > 0) busy_timer[j] <= busy_timer[j] - 1;
        if (tail_timer[j] > 0) tail_timer[j] <= tail_timer[j] - 1;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < 16; j++) wr_busy[j] = (busy_timer[j] > 0) || (tail_timer[j] > 0);
  end

  // Reads of a job stay on the port for a random time after its engines stop
  int read_timer[16];

  always_ff @(posedge clk) begin
    for (int j = 0; j < 16; j++) begin
      if (!rst_n) read_timer[j] <= 0;
      else if (busy_timer[j] > 0) read_timer[j] <= 1 + int'($urandom % 40);
      else if (read_timer[j] > 0) read_timer[j] <= read_timer[j] - 1;
    end
  end

  always_comb begin
    for (int j = 0; j < 16; j++) rd_busy[j] = (read_timer[j] > 0);
  end

  // Continuation writes, completions and retires
  always_ff @(posedge clk) begin
    wr_req_ready   <= rst_n && ($urandom % 3 != 0);
    cmpl_req_ready <= rst_n && ($urandom % 3 != 0);
    retire_ready   <= rst_n && ($urandom % 3 != 0);
    wr_rsp_valid   <= 1'b0;
    cmpl_rsp_valid <= 1'b0;
    if (rst_n) begin
      if (wr_req_valid && wr_req_ready) begin
        wr_log.push_back(wr_req);
        memory[wr_req.addr>>6] = wr_req.data;
        wr_rsp_valid <= 1'b1;
        wr_rsp       <= '{tag: wr_req.tag, error: 1'b0};
        if (!wr_req.job_write) begin
          $display("ERROR: continuation write without job_write");
          errors++;
        end
      end
      if (cmpl_req_valid && cmpl_req_ready) begin
        cmpl_log.push_back(cmpl_req);
        cmpl_rsp_valid <= 1'b1;
        cmpl_rsp       <= '{job: cmpl_req.job, error: cmpl_req.addr == cmpl_error_addr};
        if (wr_busy[cmpl_req.job]) begin
          $display("NOTE: completion while writes are busy (fenced by opw_wr)");
        end
        if (rd_busy[cmpl_req.job]) begin
          $display("ERROR: completion record of job %0d while its reads are on the port",
                   cmpl_req.job);
          errors++;
        end
      end
      if (retire_valid && retire_ready) retire_log.push_back(retire);
    end
  end

  // R1 fence check: a merge from memory never starts while the job is busy
  always_ff @(posedge clk) begin
    for (int t = 0; t < 2; t++) begin
      if (rst_n && merge_cmd_valid[t] && merge_cmd[t].src == MergeFromMemory &&
          wr_busy[merge_cmd[t].job] && !$past(
              merge_cmd_valid[t]
          )) begin
        $display("ERROR: merge pass of job %0d issued while its writes are busy", merge_cmd[t].job);
        errors++;
      end
    end
  end

  // A probe or unmatched pass reads chains, so it waits for the build's writes
  always_ff @(posedge clk) begin
    if (rst_n && hjoin_cmd_valid && hjoin_cmd.phase != HjoinBuild && wr_busy[hjoin_cmd.job] &&
        !$past(
            hjoin_cmd_valid
        )) begin
      $display("ERROR: join pass of job %0d issued while its writes are busy", hjoin_cmd.job);
      errors++;
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  typedef struct {
    int        num_keys;
    int        width[4];
    key_type_e kind[4];
    logic      nulls[4];
    longint    rows;
    longint    scratch_size;
    longint    scratch_base;
    pkt_type_e op;
    logic      bad_width;
  } sort_t;

  function automatic void put_descriptor(longint unsigned addr, sort_t s);
    desc_job_t   job;
    desc_table_t tbl;
    desc_cols_t  cols[2];
    job              = '0;
    tbl              = '0;
    cols[0]          = '0;
    cols[1]          = '0;
    job.op           = s.op;
    job.num_keys     = 8'(s.num_keys);
    job.scratch_base = s.scratch_base;
    job.scratch_size = s.scratch_size;
    tbl.row_count    = s.rows;
    tbl.num_columns  = 8'(s.num_keys + 1);
    for (int k = 0; k < s.num_keys; k++) begin
      // key k reads column 3-k so that the column mapping is exercised
      int c;
      c                              = s.num_keys - k;
      job.key[k].column              = 8'(c);
      job.key[k].kind                = s.kind[k];
      job.key[k].width               = 8'(s.width[k]);
      job.key[k].descending          = k[0];
      tbl.shape[c].width             = s.bad_width ? 8'(s.width[k] + 1) : 8'(s.width[k]);
      tbl.shape[c].stride            = 16'(s.width[k] * 2);
      tbl.shape[c].has_nulls         = s.nulls[k];
      cols[c/4].col[c%4].base        = 64'h1000_0000 * (c + 1);
      cols[c/4].col[c%4].null_bitmap = 64'h2000_0000 * (c + 1);
    end
    memory[addr>>6]     = beat_t'(job);
    memory[(addr>>6)+1] = beat_t'(tbl);
    memory[(addr>>6)+2] = beat_t'(cols[0]);
    memory[(addr>>6)+3] = beat_t'(cols[1]);
    for (int b = 4; b < 8; b++) memory[(addr>>6)+b] = '0;
  endfunction

  task automatic send_launch(pkt_type_e kind, queue_id_t queue, int index, longint desc,
                             longint out_base, longint out_size, longint cont, longint cmpl);
    launch                          <= '0;
    launch.queue_id                 <= queue;
    launch.packet_index             <= index;
    launch.pasid                    <= 20'h5;
    launch.header.kind              <= kind;
    launch.packet.descriptor_addr   <= desc;
    launch.packet.output_base       <= out_base;
    launch.packet.output_size       <= out_size;
    launch.packet.continuation_addr <= cont;
    launch.packet.completion_addr   <= cmpl;
    launch_valid                    <= 1'b1;
    // Ready is sampled mid-cycle so that the handshake edge is known
    @(negedge clk);
    while (!launch_ready) @(negedge clk);
    @(posedge clk);
    launch_valid <= 1'b0;
    @(negedge clk);
  endtask

  task automatic wait_retires(int count);
    int guard;
    guard = 0;
    while (retire_log.size() < count && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    if (retire_log.size() < count) begin
      $display("ERROR: timed out waiting for %0d retires (have %0d)", count, retire_log.size());
      errors++;
    end
  endtask

  task automatic check(logic condition, string what);
    checks++;
    if (!condition) begin
      $display("ERROR: %s", what);
      errors++;
    end
  endtask

  task automatic clear_logs();
    scan_log.delete();
    norm_log.delete();
    filt_log.delete();
    part_log.delete();
    hjoin_log.delete();
    dest_log.delete();
    join_log.delete();
    bsort_log.delete();
    for (int t = 0; t < 2; t++) begin
      merge_log[t].delete();
      leaf_log[t].delete();
      stream_log[t].delete();
      merge_cmd_cycle[t].delete();
    end
    wr_log.delete();
    leaf_all.delete();
    cmpl_log.delete();
    retire_log.delete();
  endtask

  // Reference plan from the record format rules
  function automatic int key_bytes_of(sort_t s);
    int total;
    total = 0;
    for (int k = 0; k < s.num_keys; k++) total += s.width[k] + int'(s.nulls[k]);
    return total;
  endfunction

  function automatic int slot_of(sort_t s);
    int padded;
    padded = (key_bytes_of(s) + 7) / 8 * 8;
    return (padded + 8 + 15) / 16 * 16;
  endfunction

  function automatic longint runs_of(sort_t s);
    longint blocks, run;
    blocks = 512 / slot_of(s);
    if (blocks > 32) blocks = 32;
    run = 1024 * blocks;
    return (s.rows + run - 1) / run;
  endfunction

  // A join descriptor: key k pairs column num_keys-k of table 0 with column
  // k of table 1
  function automatic void put_join_descriptor(longint unsigned addr, sort_t s, longint probe_rows,
                                              logic probe_nulls, join_type_e join_type);
    desc_table_t probe;
    desc_cols_t  probe_cols[2];
    desc_job_t   job;
    s.op = PktJoin;
    put_descriptor(addr, s);
    job               = desc_job_t'(memory[addr>>6]);
    job.join_type     = join_type;
    probe             = '0;
    probe_cols[0]     = '0;
    probe_cols[1]     = '0;
    probe.row_count   = probe_rows;
    probe.num_columns = 8'(s.num_keys);
    for (int k = 0; k < s.num_keys; k++) begin
      job.key[k].probe_column              = 8'(k);
      probe.shape[k].width                 = 8'(s.width[k]);
      probe.shape[k].stride                = 16'(s.width[k] * 4);
      probe.shape[k].has_nulls             = probe_nulls;
      probe_cols[k/4].col[k%4].base        = 64'h5000_0000 + 64'h100_0000 * k;
      probe_cols[k/4].col[k%4].null_bitmap = 64'h6000_0000 + 64'h100_0000 * k;
    end
    memory[addr>>6]     = beat_t'(job);
    memory[(addr>>6)+4] = beat_t'(probe);
    memory[(addr>>6)+5] = beat_t'(probe_cols[0]);
    memory[(addr>>6)+6] = beat_t'(probe_cols[1]);
  endfunction

  `include "tb_sched_tests.svh"


  initial begin
    abort_valid   = 1'b0;
    launch_valid  = 1'b0;
    rd_err_valid  = 1'b0;
    wr_err_valid  = 1'b0;
    spm_err_valid = 1'b0;
    front_hold    = 1'b0;
    rd_err        = '0;
    wr_err        = '0;
    spm_err       = '0;
    abort_queue   = '0;
    abort_code    = StatusQueueError;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    run_tests();
    repeat (20) @(posedge clk);
    $display("%0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || errors != 0) $fatal(1, "tb_sched failed");
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    $display("ERROR: watchdog");
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
