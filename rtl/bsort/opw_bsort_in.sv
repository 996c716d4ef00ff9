// =============================================================================
// opw_bsort_in.sv : Run generator control, lane store and staging
// =============================================================================

module opw_bsort_in
  import opw_pkg::*;
  import opw_bsort_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic                                                clk_i,
    input  logic                                                rst_sync_ni,
    input  bsort_cmd_t                                          cmd_i,
    input  logic                                                cmd_valid_i,
    output logic                                                cmd_ready_o,
    output engine_done_t                                        done_o,
    output logic                                                done_valid_o,
    input  slot_beat_t                                          rec_i,
    input  logic                                                rec_valid_i,
    output logic                                                rec_ready_o,
    input  job_mask_t                                           job_kill_next_i,
    // pass settings
    output logic                                                flush_o,
    output logic                                                start_o,
    output logic                                                clear_o,
    output job_id_t                                             job_o,
    output logic                                                long_o,
    output logic         [              2:0]                    lanes_o,
    output logic         [              3:0]                    key_words_o,
    output spm_line_t                                           group_base_o,
    output logic         [             15:0]                    group_lines_o,
    // staged halves to the network
    output logic                                                stage_valid_o,
    output logic                                                stage_high_o,
    output logic                                                stage_pair_o,
    output net_row_t                                            stage_row_o,
    output logic         [StoreRowWidth-1:0]                    stage_first_row_o,
    input  logic                                                stage_issue_i,
    // groups to the writer
    output group_t                                              group_o,
    output logic                                                group_valid_o,
    input  logic                                                group_ready_i,
    // lane store reads, all replicas together
    input  logic                                                writer_read_i,
    input  logic         [     Replicas-1:0][StoreRowWidth-1:0] writer_row_i,
    input  logic                                                refine_read_i,
    input  logic         [     Replicas-1:0][StoreRowWidth-1:0] refine_row_i,
    output beat_t        [     Replicas-1:0]                    store_data_o,
    input  logic                                                rows_free_valid_i,
    input  logic         [  StoreRowWidth:0]                    rows_free_i,
    // writer state
    input  logic                                                halves_free_i,
    input  logic                                                pass_done_i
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

  localparam int unsigned StageCountWidth = $clog2(NetWays + 1);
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
  logic             active_q;
  logic             eop_fire;

  // Commands are held off until the first edge after reset, because the idle
  // phase is also the reset state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign cmd_ready_o = (phase_q == PhaseIdle) && halves_free_i && active_q;
  assign start       = cmd_valid_i && cmd_ready_o;
  assign kill        = (phase_q == PhaseRun || phase_q == PhaseFinish) && job_kill_i[job_q];
  assign flush       = kill || (phase_q == PhaseDrain);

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
          else if (pass_done_i) phase_q <= PhaseIdle;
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
      done_valid_o  <= kill || (pass_done_i && !flush);
      done_o.job    <= job_q;
      done_o.status <= kill ? StatusAborted : StatusOk;
    end
  end

  assign flush_o       = flush;
  assign start_o       = start;
  assign clear_o       = flush || start;
  assign job_o         = job_q;
  assign long_o        = long_q;
  assign lanes_o       = lanes_q;
  assign key_words_o   = key_words_q;
  assign group_base_o  = group_base_q;
  assign group_lines_o = group_lines_q;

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

  logic store_write;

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
        .re_i   (writer_read_i || refine_read_i),
        .raddr_i(writer_read_i ? writer_row_i[j] : refine_row_i[j]),
        .rdata_o(store_data_o[j])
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
          (rows_free_valid_i ? rows_free_i : '0);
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
      stage_next_q      <= 1'b0;
    end else if (flush || start) begin
      stage_busy_q <= '0;
      stage_next_q <= 1'b0;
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
      if (stage_issue_i) begin
        stage_busy_q[stage_next_q] <= 1'b0;
        stage_next_q               <= !stage_next_q;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NetWays; i++) begin
      stage_row_o[i].pad   = (StageCountWidth'(i) >= stage_count_q[stage_next_q]);
      stage_row_o[i].label = '0;
      stage_row_o[i].word  = stage_row_o[i].pad ? '1 : stage_word_q[stage_next_q][i];
      stage_row_o[i].pos   = {stage_next_q, 4'(i)};
    end
  end

  assign stage_valid_o     = stage_busy_q[stage_next_q];
  assign stage_high_o      = stage_next_q;
  assign stage_pair_o      = (stage_busy_q == 2'b11);
  assign stage_first_row_o = stage_first_row_q;

  logic [$clog2(GroupFifoDepth+1)-1:0] group_count;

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
      .out_data_o (group_o),
      .out_valid_o(group_valid_o),
      .out_ready_i(group_ready_i),
      .count_o    (group_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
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

  issue_only_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_issue_i |-> stage_valid_o);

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
