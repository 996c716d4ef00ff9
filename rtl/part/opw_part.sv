// =============================================================================
// opw_part.sv : Hash and radix partitioner
// =============================================================================

module opw_part
  import opw_pkg::*;
  import opw_part_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  part_cmd_t  cmd_i,
    input  logic       cmd_valid_i,
    output logic       cmd_ready_o,
    output part_done_t done_o,
    output logic       done_valid_o,
    input  slot_beat_t rec_i,
    input  logic       rec_valid_i,
    output logic       rec_ready_o,
    output spm_req_t   spm_wr_req_o,
    output logic       spm_wr_req_valid_o,
    input  logic       spm_wr_req_ready_i,
    output spm_req_t   spm_rd_req_o,
    output logic       spm_rd_req_valid_o,
    input  logic       spm_rd_req_ready_i,
    input  spm_rsp_t   spm_rd_rsp_i,
    input  logic       spm_rd_rsp_valid_i,
    output wr_burst_t  wr_aw_o,
    output logic       wr_aw_valid_o,
    input  logic       wr_aw_ready_i,
    output wr_beat_t   wr_w_o,
    output logic       wr_w_valid_o,
    input  logic       wr_w_ready_i,
    input  job_mask_t  job_kill_i
);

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
  logic               alive_q;
  logic               start;
  logic               killed;
  logic               quiet;
  logic               flush;
  logic        [63:0] required_q;

  logic               hist_clear;
  logic               hist_sum;
  logic               clear_busy;
  logic               update_busy;
  logic               sum_busy;
  logic        [63:0] hist_records;
  logic        [63:0] hist_required;
  logic               hist_eop_q;
  logic               drain;
  logic               drain_done;
  logic               input_done;
  logic               scatter_busy;
  logic        [63:0] scatter_records;
  logic               header;
  logic               header_done;
  logic               reads_idle;
  logic               out_idle;
  logic               out_quiet;
  logic               scatter_part_pop;
  logic               scatter_group_done;
  logic               hist_pop;

  assign cmd_ready_o = alive_q && (state_q == PartIdle);
  assign start       = cmd_valid_i && cmd_ready_o;
  assign killed      = job_kill_i[cmd_q.job];
  assign quiet       = out_quiet && !spm_wr_req_valid_o;
  assign flush       = start || ((state_q == PartKill) && quiet);

  // Staging slots a partition: the largest power of two up to 16 that the area holds
  function automatic logic [2:0] stage_shift(logic [SpmLineWidth:0] area_lines, logic [3:0] bits);
    logic [SpmLineWidth:0] per_part;
    per_part = area_lines >> bits;
    if (per_part >= 16) return 3'd4;
    if (per_part >= 8) return 3'd3;
    if (per_part >= 4) return 3'd2;
    if (per_part >= 2) return 3'd1;
    return 3'd0;
  endfunction

  always_ff @(posedge clk_i) begin
    if (start) begin
      cmd_q         <= cmd_i;
      lanes_q       <= lanes_t'(cmd_i.shape.slot_bytes >> 4);
      stage_shift_q <= stage_shift(cmd_i.area_lines, cmd_i.bits);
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
          else if (!clear_busy) state_q <= PartRun;
        end
        PartRun: begin
          if (killed) state_q <= PartKill;
          else if (!cmd_q.scatter && hist_eop_q && !update_busy) state_q <= PartSum;
          else if (cmd_q.scatter && input_done) state_q <= PartDrain;
        end
        PartSum: begin
          if (killed) state_q <= PartKill;
          else if (!sum_busy) state_q <= PartIdle;
        end
        PartDrain: begin
          if (killed) state_q <= PartKill;
          else if (drain_done && !scatter_busy) state_q <= PartFlush;
        end
        PartFlush: begin
          if (killed) state_q <= PartKill;
          else if (reads_idle) state_q <= PartHeader;
        end
        PartHeader: begin
          if (killed) state_q <= PartKill;
          else if (header_done) state_q <= PartFinish;
        end
        PartFinish: begin
          if (killed) state_q <= PartKill;
          else if (out_idle) state_q <= PartIdle;
        end
        PartKill: if (quiet) state_q <= PartDrop;
        PartDrop: if (!killed) state_q <= PartIdle;
        default:  state_q <= PartIdle;
      endcase
    end
  end

  assign hist_clear = start && !cmd_i.scatter;
  assign hist_sum = (state_q == PartRun) && !cmd_q.scatter && hist_eop_q && !update_busy && !killed;
  assign drain = (state_q == PartRun) && cmd_q.scatter && input_done && !killed;
  assign header = (state_q == PartFlush) && reads_idle && !killed;

  // ===========================================================================
  // Done
  // ===========================================================================

  logic finish_ok;
  assign finish_ok = !killed && (((state_q == PartSum) && !sum_busy) ||
                                 ((state_q == PartFinish) && out_idle));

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
        done_o.records        <= hist_records;
        done_o.required_bytes <= hist_required;
        required_q            <= hist_required;
      end else begin
        done_o.status         <= StatusOk;
        done_o.records        <= scatter_records;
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
  group_part_t                       hash_part;
  logic                              hash_valid;
  group_part_t                       fifo_part;
  logic                              fifo_part_valid;
  logic                              group_pop;
  logic                              group_done;
  logic        [GroupCountWidth-1:0] group_count_q;
  logic        [  GroupPtrWidth-1:0] group_write_q;
  logic        [  GroupPtrWidth-1:0] group_read_q;
  logic                              group_push;
  logic                              lane_read;
  lane_t       [    WindowLanes-1:0] group_lane;
  logic                              run;
  logic                              dropping;

  assign run = (state_q == PartRun) && !killed;

  // The scatter pass takes one record a cycle
  logic [2:0] max_records;
  assign max_records = cmd_q.scatter ? 3'd1 : (cmd_q.hash ? 3'(HashLanes) : 3'(GroupRecords));
  assign dropping = (state_q == PartDrop);

  // A killed pass drops the rest of its input while the kill is held
  logic align_ready;
  assign rec_ready_o = align_ready || dropping;

  opw_part_align u_align (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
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
  assign group_ready = (32'(group_count_q) < GroupDepth);
  assign group_push  = group_valid && group_ready;

  opw_part_hash u_hash (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .key_bytes_i  (cmd_q.shape.key_bytes),
      .lanes_i      (lanes_q),
      .hash_i       (cmd_q.hash),
      .bits_i       (cmd_q.bits),
      .skip_i       (cmd_q.hash_skip),
      .group_i      (group),
      .group_valid_i(group_push),
      .part_o       (hash_part),
      .part_valid_o (hash_valid)
  );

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
      .re_i   (lane_read),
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
      .in_data_i  (hash_part),
      .in_valid_i (hash_valid),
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
  assign group_pop = hist_pop || scatter_part_pop;
  assign group_done = hist_pop || scatter_group_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_eop_q <= 1'b0;
    end else if (flush) begin
      hist_eop_q <= 1'b0;
    end else if (hist_pop && fifo_part.eop) begin
      hist_eop_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Histogram
  // ===========================================================================

  logic        init_valid;
  part_t       init_part;
  part_state_t init_state;
  logic        count_re;
  part_t       count_addr;
  count_t      count;

  opw_part_hist u_hist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .bits_i       (cmd_q.bits),
      .lanes_i      (lanes_q),
      .clear_i      (hist_clear),
      .clear_busy_o (clear_busy),
      .group_i      (fifo_part),
      .group_valid_i(hist_pop),
      .update_busy_o(update_busy),
      .sum_i        (hist_sum),
      .sum_busy_o   (sum_busy),
      .records_o    (hist_records),
      .required_o   (hist_required),
      .init_valid_o (init_valid),
      .init_part_o  (init_part),
      .init_state_o (init_state),
      .count_re_i   (count_re),
      .count_addr_i (count_addr),
      .count_o      (count)
  );

  // ===========================================================================
  // Scatter
  // ===========================================================================

  flush_t  stage;
  logic    stage_valid;
  logic    stage_ready;
  part_t   query_part;
  staged_t query_slot;
  logic    hazard;
  logic    wr_accept;

  opw_part_scatter u_scatter (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .kill_i            (killed),
      .job_i             (cmd_q.job),
      .lanes_i           (lanes_q),
      .bits_i            (cmd_q.bits),
      .stage_shift_i     (stage_shift_q),
      .area_base_i       (cmd_q.area_base),
      .page_base_i       (cmd_q.out_base[11:6]),
      .run_i             (run && cmd_q.scatter && fifo_part_valid),
      .group_part_i      (fifo_part),
      .group_valid_i     (fifo_part_valid),
      .lane_read_o       (lane_read),
      .lane_i            (group_lane),
      .part_pop_o        (scatter_part_pop),
      .group_done_o      (scatter_group_done),
      .input_done_o      (input_done),
      .drain_i           (drain),
      .drain_done_o      (drain_done),
      .records_o         (scatter_records),
      .init_valid_i      (init_valid),
      .init_part_i       (init_part),
      .init_state_i      (init_state),
      .spm_wr_req_o      (spm_wr_req_o),
      .spm_wr_req_valid_o(spm_wr_req_valid_o),
      .spm_wr_req_ready_i(spm_wr_req_ready_i),
      .flush_o           (stage),
      .flush_valid_o     (stage_valid),
      .flush_ready_i     (stage_ready),
      .query_part_o      (query_part),
      .query_slot_o      (query_slot),
      .hazard_i          (hazard),
      .wr_accept_o       (wr_accept),
      .busy_o            (scatter_busy)
  );

  // ===========================================================================
  // Staging flushes and header
  // ===========================================================================

  opw_part_out u_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .kill_i            (killed),
      .job_i             (cmd_q.job),
      .pasid_i           (cmd_q.pasid),
      .out_base_i        (cmd_q.out_base),
      .bits_i            (cmd_q.bits),
      .lanes_i           (lanes_q),
      .stage_i           (stage),
      .stage_valid_i     (stage_valid),
      .stage_ready_o     (stage_ready),
      .query_part_i      (query_part),
      .query_slot_i      (query_slot),
      .hazard_o          (hazard),
      .wr_accept_i       (wr_accept),
      .spm_rd_req_o      (spm_rd_req_o),
      .spm_rd_req_valid_o(spm_rd_req_valid_o),
      .spm_rd_req_ready_i(spm_rd_req_ready_i),
      .spm_rd_rsp_i      (spm_rd_rsp_i),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid_i),
      .header_i          (header),
      .header_done_o     (header_done),
      .count_re_o        (count_re),
      .count_addr_o      (count_addr),
      .count_i           (count),
      .wr_aw_o           (wr_aw_o),
      .wr_aw_valid_o     (wr_aw_valid_o),
      .wr_aw_ready_i     (wr_aw_ready_i),
      .wr_w_o            (wr_w_o),
      .wr_w_valid_o      (wr_w_valid_o),
      .wr_w_ready_i      (wr_w_ready_i),
      .reads_idle_o      (reads_idle),
      .idle_o            (out_idle),
      .quiet_o           (out_quiet)
  );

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
