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
    input  logic       rst_sync_ni,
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
    input  job_mask_t  job_kill_next_i
);

  // The pass flag and the area size are read by the control alone
  /* verilator lint_off UNUSEDSIGNAL */
  part_cmd_t                     cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  lanes_t                        lanes;
  logic        [            2:0] stage_shift;
  logic        [            2:0] ring_shift;
  logic                          flush;
  logic                          killed;
  group_t                        group;
  logic                          group_valid;
  group_part_t                   hash_part;
  logic                          hash_valid;
  logic                          hist_clear;
  logic                          clear_busy;
  group_part_t                   fifo_part;
  logic                          hist_pop;
  logic                          update_busy;
  logic                          hist_sum;
  logic                          sum_busy;
  logic        [           63:0] hist_records;
  logic        [           63:0] hist_required;
  logic                          scatter_run;
  logic                          fifo_part_valid;
  logic                          lane_read;
  lane_t       [WindowLanes-1:0] group_lane;
  logic                          scatter_part_pop;
  logic                          scatter_group_done;
  logic                          input_done;
  logic                          drain;
  logic                          drain_done;
  logic        [           63:0] scatter_records;
  logic                          scatter_busy;
  logic                          header;
  logic                          header_done;
  logic                          reads_idle;
  logic                          out_idle;
  logic                          out_quiet;

  // ===========================================================================
  // Passes and record groups
  // ===========================================================================

  opw_part_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i               (clk_i),
      .rst_sync_ni         (rst_sync_ni),
      .cmd_i               (cmd_i),
      .cmd_valid_i         (cmd_valid_i),
      .cmd_ready_o         (cmd_ready_o),
      .done_o              (done_o),
      .done_valid_o        (done_valid_o),
      .rec_i               (rec_i),
      .rec_valid_i         (rec_valid_i),
      .rec_ready_o         (rec_ready_o),
      .job_kill_next_i     (job_kill_next_i),
      .cmd_o               (cmd),
      .lanes_o             (lanes),
      .stage_shift_o       (stage_shift),
      .ring_shift_o        (ring_shift),
      .flush_o             (flush),
      .killed_o            (killed),
      .group_o             (group),
      .group_valid_o       (group_valid),
      .hash_part_i         (hash_part),
      .hash_valid_i        (hash_valid),
      .hist_clear_o        (hist_clear),
      .clear_busy_i        (clear_busy),
      .fifo_part_o         (fifo_part),
      .hist_pop_o          (hist_pop),
      .update_busy_i       (update_busy),
      .hist_sum_o          (hist_sum),
      .sum_busy_i          (sum_busy),
      .hist_records_i      (hist_records),
      .hist_required_i     (hist_required),
      .scatter_run_o       (scatter_run),
      .fifo_part_valid_o   (fifo_part_valid),
      .lane_read_i         (lane_read),
      .group_lane_o        (group_lane),
      .scatter_part_pop_i  (scatter_part_pop),
      .scatter_group_done_i(scatter_group_done),
      .input_done_i        (input_done),
      .drain_o             (drain),
      .drain_done_i        (drain_done),
      .scatter_records_i   (scatter_records),
      .scatter_busy_i      (scatter_busy),
      .spm_wr_req_valid_i  (spm_wr_req_valid_o),
      .header_o            (header),
      .header_done_i       (header_done),
      .reads_idle_i        (reads_idle),
      .out_idle_i          (out_idle),
      .out_quiet_i         (out_quiet)
  );

  // ===========================================================================
  // Partition of each record
  // ===========================================================================

  opw_part_hash u_hash (
      .clk_i        (clk_i),
      .rst_sync_ni  (rst_sync_ni),
      .flush_i      (flush),
      .key_bytes_i  (cmd.shape.key_bytes),
      .lanes_i      (lanes),
      .hash_i       (cmd.hash),
      .bits_i       (cmd.bits),
      .skip_i       (cmd.hash_skip),
      .group_i      (group),
      .group_valid_i(group_valid),
      .part_o       (hash_part),
      .part_valid_o (hash_valid)
  );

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
      .rst_sync_ni  (rst_sync_ni),
      .flush_i      (flush),
      .bits_i       (cmd.bits),
      .lanes_i      (lanes),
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

  flush_t                     stage;
  logic                       stage_valid;
  logic                       stage_ready;
  part_t   [ScatterBanks-1:0] query_part;
  ring_t   [ScatterBanks-1:0] query_ring;
  staged_t [ScatterBanks-1:0] query_slot;
  logic    [ScatterBanks-1:0] hazard;
  logic                       wr_accept;

  opw_part_scatter u_scatter (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .flush_i           (flush),
      .kill_i            (killed),
      .job_i             (cmd.job),
      .lanes_i           (lanes),
      .bits_i            (cmd.bits),
      .stage_shift_i     (stage_shift),
      .ring_shift_i      (ring_shift),
      .area_base_i       (cmd.area_base),
      .page_base_i       (cmd.out_base[11:6]),
      .run_i             (scatter_run),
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
      .query_ring_o      (query_ring),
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
      .rst_sync_ni       (rst_sync_ni),
      .flush_i           (flush),
      .kill_i            (killed),
      .job_i             (cmd.job),
      .pasid_i           (cmd.pasid),
      .out_base_i        (cmd.out_base),
      .bits_i            (cmd.bits),
      .lanes_i           (lanes),
      .stage_i           (stage),
      .stage_valid_i     (stage_valid),
      .stage_ready_o     (stage_ready),
      .query_part_i      (query_part),
      .query_ring_i      (query_ring),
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
  scatter_only_when_run :
  assert property (@(posedge clk_i) disable iff (!rst_sync_ni) scatter_part_pop |-> scatter_run);
`endif

endmodule
