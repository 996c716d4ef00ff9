// =============================================================================
// opw_part_ctrl.sv : Partitioner passes, record groups and their ring
// =============================================================================

module opw_part_ctrl
  import opw_pkg::*;
  import opw_part_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                          clk_i,
    input  logic                          rst_sync_ni,
    input  part_cmd_t                     cmd_i,
    input  logic                          cmd_valid_i,
    output logic                          cmd_ready_o,
    output part_done_t                    done_o,
    output logic                          done_valid_o,
    input  slot_beat_t                    rec_i,
    input  logic                          rec_valid_i,
    output logic                          rec_ready_o,
    input  job_mask_t                     job_kill_next_i,
    output part_cmd_t                     cmd_o,
    output lanes_t                        lanes_o,
    output logic        [            2:0] stage_shift_o,
    output logic        [            2:0] ring_shift_o,
    output logic                          flush_o,
    output logic                          killed_o,
    output group_t                        group_o,
    output logic                          group_valid_o,
    input  group_part_t                   hash_part_i,
    input  logic                          hash_valid_i,
    output logic                          hist_clear_o,
    input  logic                          clear_busy_i,
    output group_part_t                   fifo_part_o,
    output logic                          hist_pop_o,
    input  logic                          update_busy_i,
    output logic                          hist_sum_o,
    input  logic                          sum_busy_i,
    input  logic        [           63:0] hist_records_i,
    input  logic        [           63:0] hist_required_i,
    output logic                          scatter_run_o,
    output logic                          fifo_part_valid_o,
    input  logic                          lane_read_i,
    output lane_t       [WindowLanes-1:0] group_lane_o,
    input  logic                          scatter_part_pop_i,
    input  logic                          scatter_group_done_i,
    input  logic                          input_done_i,
    output logic                          drain_o,
    input  logic                          drain_done_i,
    input  logic        [           63:0] scatter_records_i,
    input  logic                          scatter_busy_i,
    input  logic                          spm_wr_req_valid_i,
    output logic                          header_o,
    input  logic                          header_done_i,
    input  logic                          reads_idle_i,
    input  logic                          out_idle_i,
    input  logic                          out_quiet_i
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

  localparam int unsigned GroupDepth = 8;
  localparam int unsigned GroupCountWidth = $clog2(GroupDepth + 1);
  localparam int unsigned GroupPtrWidth = $clog2(GroupDepth);

  typedef enum logic [3:0] {
    PartIdle,
    PartClear,
    PartRun,
    PartSum,
    PartDrain,
    PartFlush,
    PartHeader,
    PartFinish,
    PartKill,
    PartDrop
  } part_state_e;

  // ===========================================================================
  // Command
  // ===========================================================================

  part_state_e        state_q;
  part_cmd_t          cmd_q;
  lanes_t             lanes_q;
  logic        [ 2:0] stage_shift_q;
  logic        [ 2:0] ring_shift_q;
  logic               alive_q;
  logic               start;
  logic               killed;
  logic               quiet;
  logic               flush;
  logic        [63:0] required_q;

  logic               hist_clear;
  logic               hist_sum;
  logic               hist_eop_q;
  logic               drain;
  logic               header;
  logic               hist_pop;

  assign cmd_ready_o = alive_q && (state_q == PartIdle);
  assign start       = cmd_valid_i && cmd_ready_o;
  assign killed      = job_kill_i[cmd_q.job];
  assign quiet       = out_quiet_i && !spm_wr_req_valid_i;
  assign flush       = start || ((state_q == PartKill) && quiet);

  // Staging ring of a partition: the largest power of two up to eight bursts
  // of 16 lines that the area holds
  function automatic logic [2:0] ring_shift(logic [SpmLineWidth:0] area_lines, logic [3:0] bits);
    logic [SpmLineWidth:0] per_part;
    per_part = area_lines >> bits;
    if (per_part >= 128) return 3'd7;
    if (per_part >= 64) return 3'd6;
    if (per_part >= 32) return 3'd5;
    if (per_part >= 16) return 3'd4;
    if (per_part >= 8) return 3'd3;
    if (per_part >= 4) return 3'd2;
    if (per_part >= 2) return 3'd1;
    return 3'd0;
  endfunction

  // Lines of one burst, at most 16
  function automatic logic [2:0] stage_shift(logic [2:0] ring);
    return (ring > 3'd4) ? 3'd4 : ring;
  endfunction

  always_ff @(posedge clk_i) begin
    if (start) begin
      cmd_q         <= cmd_i;
      lanes_q       <= lanes_t'(cmd_i.shape.slot_bytes >> 4);
      ring_shift_q  <= ring_shift(cmd_i.area_lines, cmd_i.bits);
      stage_shift_q <= stage_shift(ring_shift(cmd_i.area_lines, cmd_i.bits));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      state_q <= PartIdle;
    end else begin
      alive_q <= 1'b1;
      unique case (state_q)
        PartIdle: if (start) state_q <= cmd_i.scatter ? PartRun : PartClear;
        PartClear: begin
          if (killed) state_q <= PartKill;
          else if (!clear_busy_i) state_q <= PartRun;
        end
        PartRun: begin
          if (killed) state_q <= PartKill;
          else if (!cmd_q.scatter && hist_eop_q && !update_busy_i) state_q <= PartSum;
          else if (cmd_q.scatter && input_done_i) state_q <= PartDrain;
        end
        PartSum: begin
          if (killed) state_q <= PartKill;
          else if (!sum_busy_i) state_q <= PartIdle;
        end
        PartDrain: begin
          if (killed) state_q <= PartKill;
          else if (drain_done_i && !scatter_busy_i) state_q <= PartFlush;
        end
        PartFlush: begin
          if (killed) state_q <= PartKill;
          else if (reads_idle_i) state_q <= PartHeader;
        end
        PartHeader: begin
          if (killed) state_q <= PartKill;
          else if (header_done_i) state_q <= PartFinish;
        end
        PartFinish: begin
          if (killed) state_q <= PartKill;
          else if (out_idle_i) state_q <= PartIdle;
        end
        PartKill: if (quiet) state_q <= PartDrop;
        PartDrop: if (!killed) state_q <= PartIdle;
        default:  state_q <= PartIdle;
      endcase
    end
  end

  assign hist_clear = start && !cmd_i.scatter;
  assign hist_sum = (state_q == PartRun) && !cmd_q.scatter && hist_eop_q && !update_busy_i && !killed;
  assign drain = (state_q == PartRun) && cmd_q.scatter && input_done_i && !killed;
  assign header = (state_q == PartFlush) && reads_idle_i && !killed;

  // ===========================================================================
  // Done
  // ===========================================================================

  logic finish_ok;
  assign finish_ok = !killed && (((state_q == PartSum) && !sum_busy_i) ||
                                 ((state_q == PartFinish) && out_idle_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_o       <= '0;
      required_q   <= '0;
    end else begin
      done_valid_o <= finish_ok || ((state_q == PartKill) && quiet);
      done_o.job   <= cmd_q.job;
      if ((state_q == PartKill) && quiet) begin
        done_o.status         <= StatusAborted;
        done_o.records        <= '0;
        done_o.required_bytes <= '0;
      end else if (state_q == PartSum) begin
        done_o.status         <= StatusOk;
        done_o.records        <= hist_records_i;
        done_o.required_bytes <= hist_required_i;
        required_q            <= hist_required_i;
      end else begin
        done_o.status         <= StatusOk;
        done_o.records        <= scatter_records_i;
        done_o.required_bytes <= required_q;
      end
    end
  end

  // ===========================================================================
  // Record groups and partitions
  // ===========================================================================

  group_t                            group;
  logic                              group_valid;
  logic                              group_ready;
  group_part_t                       fifo_part;
  logic                              fifo_part_valid;
  logic                              group_pop;
  logic                              group_done;
  logic        [GroupCountWidth-1:0] group_count_q;
  logic        [  GroupPtrWidth-1:0] group_write_q;
  logic        [  GroupPtrWidth-1:0] group_read_q;
  logic                              group_push;
  lane_t       [    WindowLanes-1:0] group_lane;
  logic                              run;
  logic                              dropping;

  assign run = (state_q == PartRun) && !killed;

  logic [2:0] max_records;
  assign max_records = cmd_q.hash ? 3'(HashLanes) : 3'(GroupRecords);
  assign dropping = (state_q == PartDrop);

  // A killed pass drops the rest of its input while the kill is held
  logic align_ready;
  assign rec_ready_o = align_ready || dropping;

  opw_part_align u_align (
      .clk_i        (clk_i),
      .rst_sync_ni  (rst_sync_ni),
      .flush_i      (flush),
      .enable_i     (run),
      .lanes_i      (lanes_q),
      .max_records_i(max_records),
      .rec_i        (rec_i),
      .rec_valid_i  (rec_valid_i && !dropping),
      .rec_ready_o  (align_ready),
      .group_o      (group),
      .group_valid_o(group_valid),
      .group_ready_i(group_ready)
  );

  // The group RAM holds every group inside the hash pipeline as well, so
  // the partition FIFO behind it cannot overflow
  assign group_ready       = (32'(group_count_q) < GroupDepth);
  assign group_push        = group_valid && group_ready;

  // ===========================================================================
  // Unit ports
  // ===========================================================================

  assign cmd_o             = cmd_q;
  assign lanes_o           = lanes_q;
  assign stage_shift_o     = stage_shift_q;
  assign ring_shift_o      = ring_shift_q;
  assign flush_o           = flush;
  assign killed_o          = killed;
  assign group_o           = group;
  assign group_valid_o     = group_push;
  assign hist_clear_o      = hist_clear;
  assign fifo_part_o       = fifo_part;
  assign hist_pop_o        = hist_pop;
  assign hist_sum_o        = hist_sum;
  assign scatter_run_o     = run && cmd_q.scatter && fifo_part_valid;
  assign fifo_part_valid_o = fifo_part_valid;
  assign group_lane_o      = group_lane;
  assign drain_o           = drain;
  assign header_o          = header;


  // Record lanes wait in a RAM ring while their partitions are computed.
  // The scatter pass reads a group when its record moves, and the RAM
  // output then serves as the record register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_count_q <= '0;
      group_write_q <= '0;
      group_read_q  <= '0;
    end else if (flush) begin
      group_count_q <= '0;
      group_write_q <= '0;
      group_read_q  <= '0;
    end else begin
      if (group_push) group_write_q <= group_write_q + GroupPtrWidth'(1);
      if (group_done) group_read_q <= group_read_q + GroupPtrWidth'(1);
      group_count_q <= group_count_q + GroupCountWidth'(group_push) - GroupCountWidth'(group_done);
    end
  end

  opw_ram_1r1w #(
      .Depth(GroupDepth),
      .Width($bits(group_lane))
  ) u_group_ram (
      .clk_i  (clk_i),
      .we_i   (group_push),
      .waddr_i(group_write_q),
      .wdata_i(group.lane),
      .re_i   (lane_read_i),
      .raddr_i(group_read_q),
      .rdata_o(group_lane)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (group_part_t),
      .Depth(GroupDepth)
  ) u_parts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_data_i  (hash_part_i),
      .in_valid_i (hash_valid_i),
      .in_ready_o (),
      .out_data_o (fifo_part),
      .out_valid_o(fifo_part_valid),
      .out_ready_i(group_pop),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The area size is read once, when the command is taken
  logic unused_area;
  assign unused_area = ^cmd_q.area_lines;

  assign hist_pop = run && !cmd_q.scatter && fifo_part_valid;
  assign group_pop = hist_pop || scatter_part_pop_i;
  assign group_done = hist_pop || scatter_group_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_eop_q <= 1'b0;
    end else if (flush) begin
      hist_eop_q <= 1'b0;
    end else if (hist_pop && fifo_part.eop) begin
      hist_eop_q <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  cmd_shape_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> cmd_i.bits <= 4'(MaxPartBits) && cmd_i.shape.slot_bytes >= 8'd16 &&
                cmd_i.shape.slot_bytes <= 8'd80 && cmd_i.shape.slot_bytes[3:0] == 4'd0);

  staging_area_holds_partitions :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start && cmd_i.scatter |-> (cmd_i.area_lines >> cmd_i.bits) != '0);

  no_records_in_reset_or_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_ready_o |-> state_q == PartRun || state_q == PartDrop);

  part_fifo_follows_groups :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_part_valid |-> group_count_q != '0);
`endif

endmodule
