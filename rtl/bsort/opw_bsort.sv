// =============================================================================
// opw_bsort.sv : Bitonic run generator into scratchpad groups
// =============================================================================

module opw_bsort
  import opw_pkg::*;
  import opw_bsort_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  bsort_cmd_t   cmd_i,
    input  logic         cmd_valid_i,
    output logic         cmd_ready_o,
    output engine_done_t done_o,
    output logic         done_valid_o,
    input  slot_beat_t   rec_i,
    input  logic         rec_valid_i,
    output logic         rec_ready_o,
    output spm_req_t     spm_req_o,
    output logic         spm_req_valid_o,
    input  logic         spm_req_ready_i,
    output set_token_t   half_o,
    output logic         half_valid_o,
    input  logic         half_ready_i,
    input  logic         half_free_i,
    input  job_mask_t    job_kill_i
);

  localparam int unsigned HalfWays = NetWays / 2;
  localparam int unsigned StageCountWidth = $clog2(NetWays + 1);
  localparam int unsigned CreditWidth = $clog2(PermDepth + 1);
  localparam int unsigned RunNear = 8;  // a run can end within the next beat

  typedef logic [StoreRowWidth-1:0] row_t;

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseRun,
    PhaseFinish,
    PhaseDrain
  } phase_e;

  // ===========================================================================
  // Command and phase
  // ===========================================================================

  phase_e           phase_q;
  job_id_t          job_q;
  logic      [31:0] run_records_q;
  spm_line_t        group_base_q;
  logic      [15:0] group_lines_q;
  logic      [ 2:0] lanes_q;
  logic      [ 3:0] key_words_q;
  logic             long_q;
  logic             start;
  logic             kill;
  logic             flush;
  logic             halves_free;
  logic             pass_done;

  logic             active_q;

  // Commands are held off until the first edge after reset, because the idle
  // phase is also the reset state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign cmd_ready_o = (phase_q == PhaseIdle) && halves_free && active_q;
  assign start       = cmd_valid_i && cmd_ready_o;
  assign kill        = (phase_q == PhaseRun || phase_q == PhaseFinish) && job_kill_i[job_q];
  assign flush       = kill || (phase_q == PhaseDrain);

  logic eop_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= PhaseIdle;
      job_q         <= '0;
      run_records_q <= '0;
      group_base_q  <= '0;
      group_lines_q <= '0;
      lanes_q       <= 3'd1;
      key_words_q   <= 4'd1;
      long_q        <= 1'b0;
    end else begin
      case (phase_q)
        PhaseIdle: begin
          if (start) begin
            phase_q       <= PhaseRun;
            job_q         <= cmd_i.job;
            run_records_q <= cmd_i.run_records;
            group_base_q  <= cmd_i.group_base;
            group_lines_q <= cmd_i.group_lines;
            lanes_q       <= cmd_i.shape.slot_bytes[6:4];
            key_words_q   <= 4'((cmd_i.shape.key_bytes + 8'd7) >> 3);
            long_q        <= (cmd_i.shape.key_bytes > 8'd8);
          end
        end
        PhaseRun: begin
          if (kill) phase_q <= PhaseDrain;
          else if (eop_fire) phase_q <= PhaseFinish;
        end
        PhaseFinish: begin
          if (kill) phase_q <= PhaseDrain;
          else if (pass_done) phase_q <= PhaseIdle;
        end
        default: begin
          if (!job_kill_i[job_q]) phase_q <= PhaseIdle;
        end
      endcase
    end
  end

  // A killed pass reports once and then drops its input while the kill is held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_o       <= '0;
    end else begin
      done_valid_o <= kill || (pass_done && !flush);
      done_o.job <= job_q;
      done_o.status <= kill ? StatusAborted : StatusOk;
    end
  end

  // ===========================================================================
  // Input assembly
  // ===========================================================================

  logic [            2:0]      part_q;
  logic [            5:0]      pos_q;
  logic [           31:0]      run_left_q;
  logic                        run_near_q;
  row_t                        group_first_row_q;
  logic [StoreRowWidth:0]      group_rows_q;
  row_t                        store_write_row_q;
  logic [StoreRowWidth:0]      store_used_q;

  logic [     Replicas:0][2:0] part;
  logic [     Replicas:0][5:0] pos;
  logic [   Replicas-1:0]      starts;
  logic                        lane_any;
  logic [           31:0]      run_left_next;
  logic [            2:0]      started;
  logic                        run_end;
  logic                        group_close;
  logic                        marker;
  logic                        stage_half;
  logic                        rec_fire;

  always_comb begin
    logic [2:0] part_at;
    logic [5:0] pos_at;
    part_at = part_q;
    pos_at  = pos_q;
    part[0] = part_at;
    pos[0]  = pos_at;
    for (int i = 0; i < Replicas; i++) begin
      starts[i] = (3'(i) < rec_i.lanes) && (part_at == '0);
      pos_at    = pos_at + 6'(starts[i]);
      if (3'(i) < rec_i.lanes) part_at = (part_at == lanes_q - 3'd1) ? '0 : part_at + 3'd1;
      part[i+1] = part_at;
      pos[i+1]  = pos_at;
    end
  end

  // Runs are cut by count, so the end-of-set flag of the input is not used
  logic unused_eos;
  assign unused_eos = rec_i.eos;

  assign lane_any = (rec_i.lanes != '0);
  assign started = 3'(pos[Replicas] - pos_q);
  assign run_left_next = run_left_q - 32'(started);
  assign run_end = (run_left_q == 32'(started));
  // A group closes when its last record is complete, which for wide slots is
  // one beat after that record started
  assign group_close    = (pos[Replicas] != '0) && (rec_i.eop ||
      ((run_end || pos[Replicas] == 6'(GroupRecords)) && part[Replicas] == '0));
  assign marker = rec_i.eop && (pos[Replicas] == '0);
  assign stage_half = (pos_q >= 6'(NetWays));

  logic [1:0] stage_busy_q;
  logic       group_in_ready;
  logic       input_space;

  // A close fills the high staging half even when no record reached it. Ready
  // looks only at the end-of-pass bit of the beat and at registered state, so
  // that the group and run arithmetic stays off the handshake path.
  assign input_space = (store_used_q < (StoreRowWidth + 1)'(StoreRows)) && group_in_ready &&
      !stage_busy_q[stage_half] && !(stage_busy_q[1] && (rec_i.eop || run_near_q));

  assign rec_ready_o = (phase_q == PhaseRun && !kill && input_space) || (phase_q == PhaseDrain);
  assign rec_fire = rec_valid_i && rec_ready_o && (phase_q == PhaseRun);
  assign eop_fire = rec_fire && rec_i.eop;

  // ===========================================================================
  // Lane store
  // ===========================================================================

  logic                                       store_write;
  logic                                       writer_read;
  logic  [   Replicas-1:0][StoreRowWidth-1:0] writer_row;
  logic                                       refine_read;
  logic  [   Replicas-1:0][StoreRowWidth-1:0] refine_row;
  beat_t [   Replicas-1:0]                    store_data;
  logic                                       rows_free_valid;
  logic  [StoreRowWidth:0]                    rows_free;

  assign store_write = rec_fire && lane_any;

  for (genvar j = 0; j < Replicas; j++) begin : g_replica
    opw_ram_1r1w #(
        .Depth(StoreRows),
        .Width(AxiDataWidth)
    ) u_store (
        .clk_i  (clk_i),
        .we_i   (store_write),
        .waddr_i(store_write_row_q),
        .wdata_i(rec_i.data),
        .re_i   (writer_read || refine_read),
        .raddr_i(writer_read ? writer_row[j] : refine_row[j]),
        .rdata_o(store_data[j])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_write_row_q <= '0;
      store_used_q      <= '0;
    end else if (flush || start) begin
      store_write_row_q <= '0;
      store_used_q      <= '0;
    end else begin
      if (store_write) store_write_row_q <= store_write_row_q + 1'b1;
      store_used_q <= store_used_q + (StoreRowWidth + 1)'(store_write) -
          (rows_free_valid ? rows_free : '0);
    end
  end

  // ===========================================================================
  // Groups and staging
  // ===========================================================================

  group_t                                              group_in;
  logic                                                group_push;
  logic   [1:0][        NetWays-1:0][KeyWordWidth-1:0] stage_word_q;
  logic   [1:0][StageCountWidth-1:0]                   stage_count_q;
  row_t                                                stage_first_row_q;
  logic                                                stage_issue;
  logic                                                stage_next_q;

  assign group_push = rec_fire && (group_close || marker);

  always_comb begin
    group_in           = '0;
    group_in.records   = pos[Replicas];
    group_in.run_last  = run_end || rec_i.eop;
    group_in.pass_last = rec_i.eop;
    group_in.first_row = group_first_row_q;
    group_in.rows      = group_rows_q + (StoreRowWidth + 1)'(lane_any);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q            <= '0;
      pos_q             <= '0;
      run_left_q        <= '0;
      run_near_q        <= 1'b0;
      group_first_row_q <= '0;
      group_rows_q      <= '0;
    end else if (flush) begin
      part_q            <= '0;
      pos_q             <= '0;
      group_first_row_q <= '0;
      group_rows_q      <= '0;
    end else if (start) begin
      part_q            <= '0;
      pos_q             <= '0;
      run_left_q        <= cmd_i.run_records;
      run_near_q        <= (cmd_i.run_records < 32'(RunNear));
      group_first_row_q <= '0;
      group_rows_q      <= '0;
    end else if (rec_fire) begin
      if (group_close || marker) begin
        part_q <= '0;
        pos_q <= '0;
        run_left_q <= run_end ? run_records_q : run_left_next;
        run_near_q <= run_end ? (run_records_q < 32'(RunNear)) : (run_left_next < 32'(RunNear));
        group_first_row_q <= store_write_row_q + row_t'(lane_any);
        group_rows_q <= '0;
      end else begin
        part_q       <= part[Replicas];
        pos_q        <= pos[Replicas];
        run_left_q   <= run_left_next;
        run_near_q   <= (run_left_next < 32'(RunNear));
        group_rows_q <= group_rows_q + (StoreRowWidth + 1)'(lane_any);
      end
    end
  end

  // Prefix words in compare order: key byte 0 is the most significant
  always_ff @(posedge clk_i) begin
    if (rec_fire) begin
      for (int i = 0; i < Replicas; i++) begin
        if (starts[i]) begin
          stage_word_q[pos[i][4]][pos[i][3:0]] <= byte_swap(rec_i.data[i*LaneWidth+:64]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_busy_q      <= '0;
      stage_count_q     <= '0;
      stage_first_row_q <= '0;
    end else if (flush || start) begin
      stage_busy_q <= '0;
    end else begin
      if (rec_fire && pos_q == '0 && !marker) stage_first_row_q <= group_first_row_q;
      if (rec_fire && pos_q < 6'(NetWays) && (pos[Replicas] >= 6'(NetWays) || group_close)) begin
        stage_busy_q[0] <= 1'b1;
        stage_count_q[0] <= (pos[Replicas] >= 6'(NetWays)) ? StageCountWidth'(NetWays) :
            StageCountWidth'(pos[Replicas]);
      end
      if (rec_fire && group_close) begin
        stage_busy_q[1] <= 1'b1;
        stage_count_q[1] <= (pos[Replicas] > 6'(NetWays)) ?
            StageCountWidth'(pos[Replicas] - 6'(NetWays)) : '0;
      end
      if (stage_issue) stage_busy_q[stage_next_q] <= 1'b0;
    end
  end

  group_t                                group_out;
  logic                                  group_out_valid;
  logic   [$clog2(GroupFifoDepth+1)-1:0] group_count;
  logic                                  group_out_ready;

  opw_fifo #(
      .T    (group_t),
      .Depth(GroupFifoDepth)
  ) u_group_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush || start),
      .in_data_i  (group_in),
      .in_valid_i (group_push),
      .in_ready_o (group_in_ready),
      .out_data_o (group_out),
      .out_valid_o(group_out_valid),
      .out_ready_i(group_out_ready),
      .count_o    (group_count)
  );

  // ===========================================================================
  // Pass issue
  // ===========================================================================

  logic                       net_in_valid;
  pass_e                      net_in_tag;
  net_row_t                   net_in_data;
  logic                       net_out_valid;
  pass_e                      net_out_tag;
  net_row_t                   net_out_data;

  net_row_t                   low_hold_q;
  entry_t   [   HalfWays-1:0] high_odd_hold_q;
  net_row_t                   even_hold_q;
  logic                       odd_issue_q;
  logic                       even_issue;

  logic     [CreditWidth-1:0] credits_q;
  logic                       sorting_q;
  logic                       refine_issue_valid;
  logic                       refine_issue_high;
  net_row_t                   refine_issue_data;
  logic                       refine_busy;
  perm_t                      refine_perm;
  logic                       refine_perm_valid;
  row_t                       sort_first_row_q;
  net_row_t                   stage_row;
  logic                       stage_ready;
  logic                       perm_pop;

  // The second pass of a group rides on the credit taken by its first pass
  assign stage_ready = stage_busy_q[stage_next_q] && (stage_next_q ||
      ((credits_q != '0) && !(long_q && sorting_q)));

  assign even_issue = net_out_valid && (net_out_tag == PassHigh);

  always_comb begin
    for (int i = 0; i < NetWays; i++) begin
      stage_row[i].pad   = (StageCountWidth'(i) >= stage_count_q[stage_next_q]);
      stage_row[i].label = '0;
      stage_row[i].word  = stage_row[i].pad ? '1 : stage_word_q[stage_next_q][i];
      stage_row[i].pos   = {stage_next_q, 4'(i)};
    end
  end

  // Re-entry of the even and odd ranks cannot wait, because the network
  // has no stall and only one hold register each
  always_comb begin
    net_in_valid = 1'b1;
    net_in_tag   = PassLow;
    net_in_data  = stage_row;
    stage_issue  = 1'b0;
    if (even_issue) begin
      net_in_tag = PassEven;
      for (int i = 0; i < HalfWays; i++) begin
        net_in_data[i]          = low_hold_q[2*i];
        net_in_data[HalfWays+i] = net_out_data[2*i];
      end
    end else if (odd_issue_q) begin
      net_in_tag = PassOdd;
      for (int i = 0; i < HalfWays; i++) begin
        net_in_data[i]          = low_hold_q[2*i+1];
        net_in_data[HalfWays+i] = high_odd_hold_q[i];
      end
    end else if (refine_issue_valid) begin
      net_in_tag  = refine_issue_high ? PassHigh : PassLow;
      net_in_data = refine_issue_data;
    end else if (stage_ready && !flush) begin
      stage_issue = 1'b1;
      net_in_tag  = stage_next_q ? PassHigh : PassLow;
    end else begin
      net_in_valid = 1'b0;
    end
  end

  opw_bsort_net #(
      .T  (entry_t),
      .Tag(pass_e)
  ) u_net (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush || start),
      .in_valid_i (net_in_valid),
      .in_tag_i   (net_in_tag),
      .in_data_i  (net_in_data),
      .out_valid_o(net_out_valid),
      .out_tag_o  (net_out_tag),
      .out_data_o (net_out_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_next_q <= 1'b0;
      credits_q    <= CreditWidth'(PermDepth);
      sorting_q    <= 1'b0;
      odd_issue_q  <= 1'b0;
    end else if (flush || start) begin
      stage_next_q <= 1'b0;
      credits_q    <= CreditWidth'(PermDepth);
      sorting_q    <= 1'b0;
      odd_issue_q  <= 1'b0;
    end else begin
      odd_issue_q <= even_issue;
      if (stage_issue) stage_next_q <= !stage_next_q;
      credits_q <= credits_q - CreditWidth'(stage_issue && !stage_next_q) + CreditWidth'(perm_pop);
      if (stage_issue && !stage_next_q && long_q) sorting_q <= 1'b1;
      else if (refine_perm_valid) sorting_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Holds and merge layer
  // ===========================================================================

  // Odd-even merge of the two sorted halves: the even and odd ranks are
  // sorted by the network, then one compare-exchange layer finishes
  group_row_t merged;
  logic       merge_fire;
  perm_t      result_q;
  logic       result_valid_q;

  always_comb begin
    merged[0]              = even_hold_q[0];
    merged[GroupRecords-1] = net_out_data[NetWays-1];
    for (int i = 1; i < NetWays; i++) begin
      if (even_hold_q[i] > net_out_data[i-1]) begin
        merged[2*i-1] = net_out_data[i-1];
        merged[2*i]   = even_hold_q[i];
      end else begin
        merged[2*i-1] = even_hold_q[i];
        merged[2*i]   = net_out_data[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (net_out_valid) begin
      case (net_out_tag)
        PassLow:  low_hold_q <= net_out_data;
        PassHigh: begin
          for (int i = 0; i < HalfWays; i++) high_odd_hold_q[i] <= net_out_data[2*i+1];
        end
        PassEven: even_hold_q <= net_out_data;
        default: begin
          for (int i = 0; i < GroupRecords; i++) result_q[i] <= merged[i].pos;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= merge_fire && !long_q;
    end
  end

  // Short keys need only the order of the merged group, while the tie-break
  // rounds take the whole group straight from the merge layer
  assign merge_fire = net_out_valid && (net_out_tag == PassOdd) && !flush;

  // ===========================================================================
  // Tie-break rounds
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sort_first_row_q <= '0;
    end else if (stage_issue && !stage_next_q) begin
      sort_first_row_q <= stage_first_row_q;
    end
  end

  opw_bsort_refine u_refine (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush || start),
      .lanes_per_record_i(lanes_q),
      .key_words_i       (key_words_q),
      .first_row_i       (sort_first_row_q),
      .result_i          (merged),
      .result_valid_i    (merge_fire && long_q),
      .busy_o            (refine_busy),
      .writer_read_i     (writer_read),
      .store_read_o      (refine_read),
      .store_row_o       (refine_row),
      .store_data_i      (store_data),
      .issue_valid_o     (refine_issue_valid),
      .issue_high_o      (refine_issue_high),
      .issue_data_o      (refine_issue_data),
      .issue_ready_i     (!even_issue && !odd_issue_q),
      .perm_o            (refine_perm),
      .perm_valid_o      (refine_perm_valid)
  );

  // ===========================================================================
  // Sorted order to the writer
  // ===========================================================================

  perm_t perm_in;
  logic  perm_push;
  logic  perm_in_ready;

  always_comb begin
    for (int i = 0; i < GroupRecords; i++) begin
      perm_in[i] = long_q ? refine_perm[i] : result_q[i];
    end
  end

  assign perm_push = long_q ? refine_perm_valid : result_valid_q;

  perm_t                           perm_out;
  logic                            perm_out_valid;
  logic  [$clog2(PermDepth+1)-1:0] perm_count;

  opw_fifo #(
      .T    (perm_t),
      .Depth(PermDepth)
  ) u_perm_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush || start),
      .in_data_i  (perm_in),
      .in_valid_i (perm_push),
      .in_ready_o (perm_in_ready),
      .out_data_o (perm_out),
      .out_valid_o(perm_out_valid),
      .out_ready_i(perm_pop),
      .count_o    (perm_count)
  );

  // ===========================================================================
  // Group writer
  // ===========================================================================

  opw_bsort_out u_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .start_i           (start),
      .lanes_per_record_i(lanes_q),
      .group_base_i      (group_base_q),
      .group_lines_i     (group_lines_q),
      .job_i             (job_q),
      .group_i           (group_out),
      .group_valid_i     (group_out_valid),
      .group_ready_o     (group_out_ready),
      .perm_i            (perm_out),
      .perm_valid_i      (perm_out_valid),
      .perm_ready_o      (perm_pop),
      .store_read_o      (writer_read),
      .store_row_o       (writer_row),
      .store_data_i      (store_data),
      .rows_free_valid_o (rows_free_valid),
      .rows_free_o       (rows_free),
      .spm_req_o         (spm_req_o),
      .spm_req_valid_o   (spm_req_valid_o),
      .spm_req_ready_i   (spm_req_ready_i),
      .half_o            (half_o),
      .half_valid_o      (half_valid_o),
      .half_ready_i      (half_ready_i),
      .half_free_i       (half_free_i),
      .halves_free_o     (halves_free),
      .pass_done_o       (pass_done)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  perm_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) perm_push |-> perm_in_ready);

  dense_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_fire && rec_i.lanes != 3'd4 |-> rec_i.eop);

  runs_whole_groups :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_q == PhaseRun |-> run_records_q[4:0] == '0);

  slot_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_q == PhaseRun |-> lanes_q >= 3'd1 && lanes_q <= 3'd5);

  group_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_fire && group_close |-> part[Replicas] == '0);

  refine_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_fire && long_q |-> !refine_busy);

  // Every sorted group holds its credit until the writer takes its order
  credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(credits_q) + 32'(perm_count) <= PermDepth);

  // Every group in the queue except the pass end marker owns lane-store rows
  group_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(group_count) <= 32'(store_used_q) + 1);

  area_in_scratchpad :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_q == PhaseRun |-> 32'(group_base_q) + 2 * 32'(group_lines_q) <=
      SpmBanks * Cfg.SpmBankLines);

  input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ));
`endif

endmodule
