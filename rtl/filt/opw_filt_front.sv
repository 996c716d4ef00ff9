// =============================================================================
// opw_filt_front.sv : Filter commands, program load, tree and records
// =============================================================================

module opw_filt_front
  import opw_pkg::*;
  import opw_filt_pkg::*;
#(
    // The filter has no configurable size
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                             clk_i,
    input  logic                             rst_sync_ni,
    input  filt_cmd_t                        cmd_i,
    input  logic                             cmd_valid_i,
    output logic                             cmd_ready_o,
    output engine_done_t                     done_o,
    output logic                             done_valid_o,
    output rd_ctrl_req_t                     rd_req_o,
    output logic                             rd_req_valid_o,
    input  logic                             rd_req_ready_i,
    input  rd_ctrl_rsp_t                     rd_rsp_i,
    input  logic                             rd_rsp_valid_i,
    output logic                             rd_rsp_ready_o,
    input  rec_dest_e                        dest_i,
    input  logic                             raw_i,
    input  slot_beat_t   [              1:0] rec_i,
    input  logic         [              1:0] rec_valid_i,
    output logic         [              1:0] rec_ready_o,
    output slot_beat_t                       rec_o,
    output logic         [              2:0] rec_valid_o,
    input  logic         [              2:0] rec_ready_i,
    input  job_mask_t                        job_kill_next_i,
    output logic                             flush_o,
    output pred_t        [MaxPredicates-1:0] pred_o,
    output logic         [MaxPredicates-1:0] present_o,
    output logic                             load_done_o,
    output status_e                          load_status_o,
    output logic                             load_busy_o,
    input  tile_mask_t   [MaxPredicates-1:0] pred_mask_i,
    input  logic         [MaxPredicates-1:0] pred_mask_valid_i,
    output logic         [MaxPredicates-1:0] pred_mask_ready_o,
    output logic         [MaxPredicates-1:0] row_we_o,
    output logic         [      InSlots-1:0] row_slots_o,
    output logic         [MaxPredicates-1:0] word_we_o,
    output logic         [PredWordWidth-1:0] word_waddr_o,
    output word_t                            word_wdata_o,
    output logic         [MaxPredicates-1:0] load_re_o,
    output logic         [PredWordWidth-1:0] load_raddr_o,
    input  word_t        [MaxPredicates-1:0] word_rdata_i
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

  // Destination and source of the record path
  rec_dest_e dest_q;
  logic      raw_q;

  // The scheduler holds both for the whole pass, so a copy a cycle late
  // keeps its flops off the record handshakes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dest_q <= RecToBsort;
      raw_q  <= 1'b0;
    end else begin
      dest_q <= dest_i;
      raw_q  <= raw_i;
    end
  end

  // ===========================================================================
  // Command
  // ===========================================================================

  filt_state_e                     state_q;
  filt_cmd_t                       cmd_q;
  logic                            ready_q;
  logic                            pass_all_q;
  logic                            reject_all_q;
  status_e                         pass_status_q;
  logic                            cmd_take;
  logic                            kill;
  logic                            flush;
  logic                            rec_flush;
  logic                            pass_end;
  logic                            flush_q;
  logic                            load_start;
  logic                            load_pending_q;
  logic                            load_busy;
  logic                            load_done;
  status_e                         load_status;
  pred_t       [MaxPredicates-1:0] pred;
  logic        [MaxPredicates-1:0] present;

  assign cmd_ready_o = ready_q && (state_q == FiltIdle);
  assign cmd_take    = cmd_valid_i && cmd_ready_o;
  assign kill        = (state_q != FiltIdle) && job_kill_i[cmd_q.job];
  assign flush       = kill || cmd_take;

  // The record path is empty between passes, as records only move in a
  // pass, so it is held in flush while idle instead of being flushed by the
  // command. This keeps the command handshake off the record queue counters.
  assign rec_flush   = kill || (state_q == FiltIdle);

  // The evaluators apply the flush a cycle after the front, so a mask that
  // they offer in that cycle is ignored
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_q <= 1'b0;
    else flush_q <= flush;
  end

  // The load starts a cycle after the command, from the held copy, which
  // keeps the command port off the paths into the constant RAMs
  assign load_start = load_pending_q && (state_q == FiltLoad) && !kill;

  // Presence only changes between passes, so it is held in flops to keep
  // the command copy off the mask paths
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present <= '0;
    end else begin
      present <= '0;
      for (int p = 0; p < MaxPredicates; p++) begin
        if ((4'(p) < cmd_q.num_predicates) && (pred[p].table_sel == cmd_q.table_sel)) begin
          present[p] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q        <= 1'b0;
      load_pending_q <= 1'b0;
      state_q        <= FiltIdle;
      cmd_q          <= '0;
      pass_all_q     <= 1'b0;
      reject_all_q   <= 1'b0;
      pass_status_q  <= StatusOk;
      done_valid_o   <= 1'b0;
      done_o         <= '0;
    end else begin
      ready_q        <= 1'b1;
      load_pending_q <= cmd_take && (cmd_i.num_predicates != '0);
      done_valid_o   <= 1'b0;

      unique case (state_q)
        FiltIdle: begin
          if (cmd_take) begin
            cmd_q         <= cmd_i;
            pass_status_q <= StatusOk;
            pass_all_q    <= 1'b1;
            reject_all_q  <= 1'b0;
            if (cmd_i.num_predicates != '0) begin
              state_q <= FiltLoad;
            end else if (cmd_i.check_only) begin
              done_valid_o <= 1'b1;
              done_o       <= '{job: cmd_i.job, status: StatusOk};
            end else begin
              state_q <= FiltPass;
            end
          end
        end

        // A pass whose program fails its checks drops every row
        FiltLoad: begin
          if (load_done) begin
            if (cmd_q.check_only) begin
              done_valid_o <= 1'b1;
              done_o       <= '{job: cmd_q.job, status: load_status};
              state_q      <= FiltIdle;
            end else begin
              state_q       <= FiltPass;
              pass_status_q <= load_status;
              pass_all_q    <= (load_status == StatusOk) && (present == '0);
              reject_all_q  <= (load_status != StatusOk);
            end
          end
        end

        FiltPass: begin
          if (pass_end) begin
            done_valid_o <= 1'b1;
            done_o       <= '{job: cmd_q.job, status: pass_status_q};
            state_q      <= FiltIdle;
          end
        end

        FiltDrain: if (!load_busy) state_q <= FiltIdle;

        default: state_q <= FiltIdle;
      endcase

      // Reported once, while the load may still wait for its responses
      if (kill && state_q != FiltDrain) begin
        done_valid_o <= 1'b1;
        done_o       <= '{job: cmd_q.job, status: StatusAborted};
        state_q      <= FiltDrain;
      end
    end
  end

  // ===========================================================================
  // Program load
  // ===========================================================================

  logic                             load_word_we;
  logic         [WordAddrWidth-1:0] load_word_waddr;
  word_t                            load_word_wdata;
  logic                             load_word_re;
  logic         [WordAddrWidth-1:0] load_word_raddr;
  word_t                            load_word_rdata;
  logic         [  PredIdWidth-1:0] load_read_pred_q;
  logic                             row_we;
  logic         [  PredIdWidth-1:0] row_waddr;
  logic         [      InSlots-1:0] row_slots;
  logic         [MaxPredicates-1:0] load_pred_sel;

  rd_ctrl_rsp_t                     load_rsp;
  logic                             load_rsp_valid;
  logic                             load_rsp_ready;

  // Program words go from the response straight to the evaluator RAMs, so
  // the response is registered on entry. One entry passes a beat every second
  // cycle, which is enough for a load that precedes the pass.
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (rd_ctrl_rsp_t),
      .Depth(1)
  ) u_rsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (rd_rsp_i),
      .in_valid_i (rd_rsp_valid_i),
      .in_ready_o (rd_rsp_ready_o),
      .out_data_o (load_rsp),
      .out_valid_o(load_rsp_valid),
      .out_ready_i(load_rsp_ready),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  opw_filt_load u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (load_start),
      .cmd_i         (cmd_q),
      .abort_i       (kill),
      .busy_o        (load_busy),
      .done_o        (load_done),
      .status_o      (load_status),
      .pred_o        (pred),
      .rd_req_o      (rd_req_o),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_rsp_i      (load_rsp),
      .rd_rsp_valid_i(load_rsp_valid),
      .rd_rsp_ready_o(load_rsp_ready),
      .word_we_o     (load_word_we),
      .word_waddr_o  (load_word_waddr),
      .word_wdata_o  (load_word_wdata),
      .word_re_o     (load_word_re),
      .word_raddr_o  (load_word_raddr),
      .word_rdata_i  (load_word_rdata),
      .row_we_o      (row_we),
      .row_waddr_o   (row_waddr),
      .pred_sel_o    (load_pred_sel),
      .row_slots_o   (row_slots)
  );

  // ===========================================================================
  // Evaluator ports
  // ===========================================================================

  logic tile_fire;
  logic mask_ready;
  logic pack_ready;

  always_comb begin
    for (int p = 0; p < MaxPredicates; p++) begin
      row_we_o[p]  = row_we && load_pred_sel[p];
      word_we_o[p] = load_word_we && load_pred_sel[p];
      load_re_o[p] = load_word_re && load_pred_sel[p];
    end
  end

  assign flush_o       = flush_q;
  assign pred_o        = pred;
  assign present_o     = present;
  assign load_done_o   = load_done;
  assign load_status_o = load_status;
  assign load_busy_o   = load_busy;
  assign row_slots_o   = row_slots;
  assign word_waddr_o  = load_word_waddr[PredWordWidth-1:0];
  assign word_wdata_o  = load_word_wdata;
  assign load_raddr_o  = load_word_raddr[PredWordWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) load_read_pred_q <= '0;
    else if (load_word_re) load_read_pred_q <= load_word_raddr[9:7];
  end

  assign load_word_rdata = word_rdata_i[load_read_pred_q];

  // ===========================================================================
  // AND/OR tree
  // ===========================================================================

  typedef struct packed {
    logic [TileRows-1:0] rows;
    logic                absent;
  } node_t;

  function automatic node_t combine(node_t a, node_t b, logic is_or);
    node_t result;
    result.absent = a.absent && b.absent;
    if (a.absent) result.rows = b.rows;
    else if (b.absent) result.rows = a.rows;
    else if (is_or) result.rows = a.rows | b.rows;
    else result.rows = a.rows & b.rows;
    return result;
  endfunction

  node_t      [MaxPredicates-1:0] leaf;
  node_t      [              3:0] level1;
  node_t      [              1:0] level2;
  node_t                          root;
  logic       [              6:0] tile_rows;
  tile_mask_t                     tile;
  logic                           tile_valid;
  logic                           tile_ready;
  logic                           tile_direct;
  tile_mask_t                     queued_mask;
  logic                           queued_mask_valid;
  tile_mask_t                     mask;
  logic                           mask_valid;

  // Masks are registered on entry, so that the join of the evaluators'
  // masks is formed from flops and no evaluator's valid reaches another's
  // ready. A tile takes at least 16 cycles, so one entry is enough.
  tile_mask_t [MaxPredicates-1:0] pred_mask;
  logic       [MaxPredicates-1:0] pred_mask_valid;
  logic       [MaxPredicates-1:0] pred_mask_pop;

  for (genvar p = 0; p < MaxPredicates; p++) begin : g_mask_in
    /* verilator lint_off PINCONNECTEMPTY */
    opw_fifo #(
        .T    (tile_mask_t),
        .Depth(1)
    ) u_mask_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .in_data_i  (pred_mask_i[p]),
        .in_valid_i (pred_mask_valid_i[p] && !flush_q),
        .in_ready_o (pred_mask_ready_o[p]),
        .out_data_o (pred_mask[p]),
        .out_valid_o(pred_mask_valid[p]),
        .out_ready_i(pred_mask_pop[p]),
        .count_o    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  assign pred_mask_pop = tile_fire ? present : '0;

  // Every present predicate has the mask of the same tile at its head
  assign tile_valid = (present != '0) && ((present & ~pred_mask_valid) == '0);

  always_comb begin
    tile_rows = '0;
    for (int p = MaxPredicates - 1; p >= 0; p--) if (present[p]) tile_rows = pred_mask[p].rows;
    for (int p = 0; p < MaxPredicates; p++)
    leaf[p] = '{rows: pred_mask[p].bits, absent: !present[p]};
    for (int n = 0; n < 4; n++) level1[n] = combine(leaf[2*n], leaf[2*n+1], cmd_q.tree[n]);
    for (int n = 0; n < 2; n++) level2[n] = combine(level1[2*n], level1[2*n+1], cmd_q.tree[4+n]);
    root = combine(level2[0], level2[1], cmd_q.tree[6]);
  end

  assign tile        = '{bits: root.rows, rows: tile_rows};

  // A tile goes straight to the records when none is queued ahead of it,
  // which saves the queue cycle on the first mask of every pass
  assign tile_direct = tile_valid && !queued_mask_valid && mask_ready;
  assign tile_fire   = tile_valid && (tile_direct || tile_ready);
  assign mask        = queued_mask_valid ? queued_mask : tile;
  assign mask_valid  = queued_mask_valid || tile_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (tile_mask_t),
      .Depth(2)
  ) u_tile_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_data_i  (tile),
      .in_valid_i (tile_valid && !tile_direct),
      .in_ready_o (tile_ready),
      .out_data_o (queued_mask),
      .out_valid_o(queued_mask_valid),
      .out_ready_i(mask_ready),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Records
  // ===========================================================================

  // The mask of a tile can come a tile or more after its records, because
  // a late column of the tile starts its evaluation only when it arrives.
  // The queue keeps the normalizer moving meanwhile.
  slot_beat_t queued_rec;
  logic       queued_rec_valid;
  logic       rec_queue_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  slot_beat_t rec_in;
  logic       rec_in_valid;
  logic       rec_in_ready;
  slot_beat_t rec_out;
  logic       rec_out_valid;
  logic       rec_out_ready;

  // Records come from the normalizer, or from the record packer on a record
  // scan of partitions
  assign rec_in       = raw_q ? rec_i[1] : rec_i[0];
  assign rec_in_valid = rec_valid_i[raw_q];

  opw_fifo #(
      .T    (slot_beat_t),
      .Depth(RecordDepth)
  ) u_rec_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (rec_flush),
      .in_data_i  (rec_in),
      .in_valid_i (rec_in_valid),
      .in_ready_o (rec_queue_ready),
      .out_data_o (queued_rec),
      .out_valid_o(queued_rec_valid),
      .out_ready_i(pack_ready),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  opw_filt_pack u_pack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (rec_flush),
      .active_i      (state_q == FiltPass),
      .pass_all_i    (pass_all_q),
      .reject_all_i  (reject_all_q),
      .record_lanes_i(cmd_q.slot_bytes[6:4]),
      .mask_i        (mask),
      .mask_valid_i  (mask_valid),
      .mask_ready_o  (mask_ready),
      .rec_i         (queued_rec),
      .rec_valid_i   (queued_rec_valid),
      .rec_ready_o   (pack_ready),
      .rec_o         (rec_out),
      .rec_valid_o   (rec_out_valid),
      .rec_ready_i   (rec_out_ready)
  );

  // Records of a killed pass are taken and dropped until the pass closes
  assign rec_in_ready = ready_q && (kill || (rec_queue_ready && state_q == FiltPass));
  assign rec_ready_o  = {rec_in_ready && raw_q, rec_in_ready && !raw_q};

  // ===========================================================================
  // Engine select
  // ===========================================================================

  // Kept records wait in a two-entry queue, so that an engine's ready only
  // reaches the queue and not the packer
  slot_beat_t kept;
  logic       kept_valid;
  logic       kept_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (slot_beat_t),
      .Depth(2)
  ) u_kept_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (rec_flush),
      .in_data_i  (rec_out),
      .in_valid_i (rec_out_valid),
      .in_ready_o (rec_out_ready),
      .out_data_o (kept),
      .out_valid_o(kept_valid),
      .out_ready_i(kept_ready),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rec_o    = kept;
  assign pass_end = kept_valid && kept_ready && kept.eop;

  always_comb begin
    rec_valid_o = '0;
    kept_ready  = 1'b0;
    for (int d = 0; d < 3; d++) begin
      if (dest_q == rec_dest_e'(d)) begin
        rec_valid_o[d] = kept_valid;
        kept_ready     = rec_ready_i[d];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  cmd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_o |=> cmd_valid_i);

  records_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_o != '0 |-> state_q == FiltPass);

  // The copies of the pass routing are a cycle late, which is safe only
  // while no beat is offered across a change
  record_route_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_valid |-> dest_i == dest_q);

  record_source_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_in_valid |-> raw_i == raw_q);

  row_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_we |-> load_pred_sel == MaxPredicates'(1) << row_waddr);

  word_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_word_we |-> load_pred_sel == MaxPredicates'(1) << load_word_waddr[9:7]);

  one_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rec_valid_o));

  tile_has_predicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tile_fire |-> !root.absent);

  slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_take && !cmd_i.check_only |-> cmd_i.slot_bytes >= 8'd16 && cmd_i.slot_bytes <= 8'd80 &&
      cmd_i.slot_bytes[3:0] == '0);
`endif

endmodule
