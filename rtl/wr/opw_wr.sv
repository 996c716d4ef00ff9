// =============================================================================
// opw_wr.sv : Write DMA with record streams and release fence
// =============================================================================

module opw_wr
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_sync_ni,
    // AXI4 write channels
    output axi_ax_t                         aw_o,
    output logic                            aw_valid_o,
    input  logic                            aw_ready_i,
    output axi_w_t                          w_o,
    output logic                            w_valid_o,
    input  logic                            w_ready_i,
    input  axi_b_t                          b_i,
    input  logic                            b_valid_i,
    output logic                            b_ready_o,
    // record streams (StreamMerge0, StreamMerge1, StreamJoin, StreamPart)
    input  stream_cfg_t    [NumStreams-1:0] stream_cfg_i,
    input  logic           [NumStreams-1:0] stream_cfg_valid_i,
    input  slot_beat_t     [NumStreams-1:0] stream_i,
    input  logic           [NumStreams-1:0] stream_valid_i,
    output logic           [NumStreams-1:0] stream_ready_o,
    output stream_status_t [NumStreams-1:0] stream_status_o,
    // control clients
    input  wr_ctrl_req_t                    cmdq_req_i,
    input  logic                            cmdq_req_valid_i,
    output logic                            cmdq_req_ready_o,
    output wr_ctrl_rsp_t                    cmdq_rsp_o,
    output logic                            cmdq_rsp_valid_o,
    input  logic                            cmdq_rsp_ready_i,
    input  wr_ctrl_req_t                    sched_req_i,
    input  logic                            sched_req_valid_i,
    output logic                            sched_req_ready_o,
    output wr_ctrl_rsp_t                    sched_rsp_o,
    output logic                            sched_rsp_valid_o,
    input  logic                            sched_rsp_ready_i,
    input  wr_ctrl_req_t                    chain_req_i,
    input  logic                            chain_req_valid_i,
    output logic                            chain_req_ready_o,
    output wr_ctrl_rsp_t                    chain_rsp_o,
    output logic                            chain_rsp_valid_o,
    input  logic                            chain_rsp_ready_i,
    // burst client (partitioner)
    input  wr_burst_t                       part_aw_i,
    input  logic                            part_aw_valid_i,
    output logic                            part_aw_ready_o,
    input  wr_beat_t                        part_w_i,
    input  logic                            part_w_valid_i,
    output logic                            part_w_ready_o,
    // completion records (release fence)
    input  cmpl_req_t                       cmpl_req_i,
    input  logic                            cmpl_req_valid_i,
    output logic                            cmpl_req_ready_o,
    output cmpl_rsp_t                       cmpl_rsp_o,
    output logic                            cmpl_rsp_valid_o,
    output addr_t                           signal_note_o,
    output logic                            signal_note_valid_o,
    output job_mask_t                       job_busy_o,
    output job_err_t                        err_o,
    output logic                            err_valid_o,
    input  logic                            err_ready_i,
    input  job_mask_t                       job_kill_next_i,
    output logic                            beat_o
);

  // ===========================================================================
  // Record streams
  // ===========================================================================

  addr_t   [NumStreams-1:0]      stream_addr;
  logic    [NumStreams-1:0][4:0] stream_beats;
  logic    [NumStreams-1:0]      stream_burst_valid;
  logic    [NumStreams-1:0]      stream_burst_take;
  beat_t   [NumStreams-1:0]      stream_wdata;
  strb_t   [NumStreams-1:0]      stream_wstrb;
  logic    [NumStreams-1:0]      stream_wvalid;
  logic    [NumStreams-1:0]      stream_wtake;
  logic    [NumStreams-1:0]      stream_b_done;
  logic                          b_error;
  job_id_t [NumStreams-1:0]      stream_job;
  pasid_t  [NumStreams-1:0]      stream_pasid;
  logic    [NumStreams-1:0]      stream_busy;
  job_id_t [NumStreams-1:0]      stream_load_job;
  logic    [NumStreams-1:0]      stream_load_wait;

  for (genvar k = 0; k < NumStreams; k++) begin : g_stream
    opw_wr_stream u_stream (
        .clk_i          (clk_i),
        .rst_sync_ni    (rst_sync_ni),
        .cfg_i          (stream_cfg_i[k]),
        .cfg_valid_i    (stream_cfg_valid_i[k]),
        .in_i           (stream_i[k]),
        .in_valid_i     (stream_valid_i[k]),
        .in_ready_o     (stream_ready_o[k]),
        .job_kill_next_i(job_kill_next_i),
        .burst_addr_o   (stream_addr[k]),
        .burst_beats_o  (stream_beats[k]),
        .burst_valid_o  (stream_burst_valid[k]),
        .burst_ready_i  (stream_burst_take[k]),
        .wdata_o        (stream_wdata[k]),
        .wstrb_o        (stream_wstrb[k]),
        .wvalid_o       (stream_wvalid[k]),
        .wready_i       (stream_wtake[k]),
        .b_done_i       (stream_b_done[k]),
        .b_error_i      (b_error),
        .status_o       (stream_status_o[k]),
        .job_o          (stream_job[k]),
        .load_job_o     (stream_load_job[k]),
        .load_wait_o    (stream_load_wait[k]),
        .pasid_o        (stream_pasid[k]),
        .busy_o         (stream_busy[k])
    );
  end

  // ===========================================================================
  // Control clients
  // ===========================================================================

  wr_ctrl_req_t  [WrCtrlClients-1:0] ctrl_req;
  logic          [WrCtrlClients-1:0] ctrl_req_valid;
  logic          [WrCtrlClients-1:0] ctrl_req_ready;
  wr_ctrl_rsp_t  [WrCtrlClients-1:0] ctrl_rsp;
  logic          [WrCtrlClients-1:0] ctrl_rsp_valid;
  logic          [WrCtrlClients-1:0] ctrl_rsp_ready;
  wr_ctrl_req_t  [WrCtrlClients-1:0] ctrl_head;
  logic          [WrCtrlClients-1:0] ctrl_head_valid;
  logic          [WrCtrlClients-1:0] ctrl_pop;
  logic          [WrCtrlClients-1:0] ctrl_meta_ready;
  wr_ctrl_meta_t [WrCtrlClients-1:0] ctrl_meta;
  logic          [WrCtrlClients-1:0] ctrl_b_pop;
  logic          [WrCtrlClients-1:0] ctrl_counted;
  job_id_t       [WrCtrlClients-1:0] ctrl_accept_job;

  assign ctrl_req[0]       = cmdq_req_i;
  assign ctrl_req[1]       = sched_req_i;
  assign ctrl_req[2]       = chain_req_i;
  assign ctrl_req_valid[0] = cmdq_req_valid_i;
  assign ctrl_req_valid[1] = sched_req_valid_i;
  assign ctrl_req_valid[2] = chain_req_valid_i;
  assign cmdq_req_ready_o  = ctrl_req_ready[0];
  assign sched_req_ready_o = ctrl_req_ready[1];
  assign chain_req_ready_o = ctrl_req_ready[2];
  assign cmdq_rsp_o        = ctrl_rsp[0];
  assign sched_rsp_o       = ctrl_rsp[1];
  assign chain_rsp_o       = ctrl_rsp[2];
  assign cmdq_rsp_valid_o  = ctrl_rsp_valid[0];
  assign sched_rsp_valid_o = ctrl_rsp_valid[1];
  assign chain_rsp_valid_o = ctrl_rsp_valid[2];
  assign ctrl_rsp_ready[0] = cmdq_rsp_ready_i;
  assign ctrl_rsp_ready[1] = sched_rsp_ready_i;
  assign ctrl_rsp_ready[2] = chain_rsp_ready_i;

  for (genvar c = 0; c < WrCtrlClients - 1; c++) begin : g_ctrl
    opw_wr_ctrl #(
        .Owed(WrCtrlOwed)
    ) u_ctrl (
        .clk_i           (clk_i),
        .rst_sync_ni     (rst_sync_ni),
        .req_i           (ctrl_req[c]),
        .req_valid_i     (ctrl_req_valid[c]),
        .req_ready_o     (ctrl_req_ready[c]),
        .rsp_o           (ctrl_rsp[c]),
        .rsp_valid_o     (ctrl_rsp_valid[c]),
        .rsp_ready_i     (ctrl_rsp_ready[c]),
        .accept_job_o    (ctrl_accept_job[c]),
        .accept_counted_o(ctrl_counted[c]),
        .head_o          (ctrl_head[c]),
        .head_valid_o    (ctrl_head_valid[c]),
        .pop_i           (ctrl_pop[c]),
        .meta_ready_o    (ctrl_meta_ready[c]),
        .meta_o          (ctrl_meta[c]),
        .b_pop_i         (ctrl_b_pop[c]),
        .b_error_i       (b_error)
    );
  end

  // The chain writer is the last client. A build that spills writes one chain
  // line after another, so its lines leave as bursts.
  logic [4:0] chain_beats;
  logic [4:0] chain_b_beats;
  beat_t      chain_beat;
  strb_t      chain_beat_strb;
  logic       chain_beat_valid;
  logic       chain_beat_pop;

  opw_wr_chain #(
      .Owed(WrChainOwed)
  ) u_chain (
      .clk_i           (clk_i),
      .rst_sync_ni     (rst_sync_ni),
      .req_i           (ctrl_req[WrCtrlClients-1]),
      .req_valid_i     (ctrl_req_valid[WrCtrlClients-1]),
      .req_ready_o     (ctrl_req_ready[WrCtrlClients-1]),
      .rsp_o           (ctrl_rsp[WrCtrlClients-1]),
      .rsp_valid_o     (ctrl_rsp_valid[WrCtrlClients-1]),
      .rsp_ready_i     (ctrl_rsp_ready[WrCtrlClients-1]),
      .accept_job_o    (ctrl_accept_job[WrCtrlClients-1]),
      .accept_counted_o(ctrl_counted[WrCtrlClients-1]),
      .head_o          (ctrl_head[WrCtrlClients-1]),
      .head_beats_o    (chain_beats),
      .head_valid_o    (ctrl_head_valid[WrCtrlClients-1]),
      .pop_i           (ctrl_pop[WrCtrlClients-1]),
      .meta_ready_o    (ctrl_meta_ready[WrCtrlClients-1]),
      .beat_o          (chain_beat),
      .beat_strb_o     (chain_beat_strb),
      .beat_valid_o    (chain_beat_valid),
      .beat_pop_i      (chain_beat_pop),
      .meta_o          (ctrl_meta[WrCtrlClients-1]),
      .meta_beats_o    (chain_b_beats),
      .b_pop_i         (ctrl_b_pop[WrCtrlClients-1]),
      .b_error_i       (b_error)
  );

  // ===========================================================================
  // Burst client
  // ===========================================================================

  wr_burst_t burst_head;
  logic      burst_head_valid;
  logic      burst_pop;
  logic      burst_accept;
  job_id_t   burst_accept_job;
  wr_beat_t  burst_beat;
  logic      burst_beat_valid;
  logic      burst_beat_pop;

  opw_wr_burst u_burst (
      .clk_i          (clk_i),
      .rst_sync_ni    (rst_sync_ni),
      .part_aw_i      (part_aw_i),
      .part_aw_valid_i(part_aw_valid_i),
      .part_aw_ready_o(part_aw_ready_o),
      .part_w_i       (part_w_i),
      .part_w_valid_i (part_w_valid_i),
      .part_w_ready_o (part_w_ready_o),
      .accept_o       (burst_accept),
      .accept_job_o   (burst_accept_job),
      .head_o         (burst_head),
      .head_valid_o   (burst_head_valid),
      .pop_i          (burst_pop),
      .beat_o         (burst_beat),
      .beat_valid_o   (burst_beat_valid),
      .beat_pop_i     (burst_beat_pop)
  );

  // ===========================================================================
  // Port arbitration and release fence
  // ===========================================================================

  opw_wr_port #(
      .Cfg(Cfg)
  ) u_port (
      .clk_i               (clk_i),
      .rst_sync_ni         (rst_sync_ni),
      .aw_o                (aw_o),
      .aw_valid_o          (aw_valid_o),
      .aw_ready_i          (aw_ready_i),
      .w_o                 (w_o),
      .w_valid_o           (w_valid_o),
      .w_ready_i           (w_ready_i),
      .b_i                 (b_i),
      .b_valid_i           (b_valid_i),
      .b_ready_o           (b_ready_o),
      .stream_addr_i       (stream_addr),
      .stream_beats_i      (stream_beats),
      .stream_burst_valid_i(stream_burst_valid),
      .stream_burst_take_o (stream_burst_take),
      .stream_wdata_i      (stream_wdata),
      .stream_wstrb_i      (stream_wstrb),
      .stream_wvalid_i     (stream_wvalid),
      .stream_wtake_o      (stream_wtake),
      .stream_b_done_o     (stream_b_done),
      .b_error_o           (b_error),
      .stream_job_i        (stream_job),
      .stream_pasid_i      (stream_pasid),
      .stream_busy_i       (stream_busy),
      .stream_load_job_i   (stream_load_job),
      .stream_load_wait_i  (stream_load_wait),
      .ctrl_head_i         (ctrl_head),
      .ctrl_head_valid_i   (ctrl_head_valid),
      .ctrl_pop_o          (ctrl_pop),
      .ctrl_meta_ready_i   (ctrl_meta_ready),
      .ctrl_meta_i         (ctrl_meta),
      .ctrl_b_pop_o        (ctrl_b_pop),
      .ctrl_counted_i      (ctrl_counted),
      .ctrl_accept_job_i   (ctrl_accept_job),
      .chain_beats_i       (chain_beats),
      .chain_b_beats_i     (chain_b_beats),
      .chain_beat_i        (chain_beat),
      .chain_beat_strb_i   (chain_beat_strb),
      .chain_beat_valid_i  (chain_beat_valid),
      .chain_beat_pop_o    (chain_beat_pop),
      .burst_head_i        (burst_head),
      .burst_head_valid_i  (burst_head_valid),
      .burst_pop_o         (burst_pop),
      .burst_accept_i      (burst_accept),
      .burst_accept_job_i  (burst_accept_job),
      .burst_beat_i        (burst_beat),
      .burst_beat_valid_i  (burst_beat_valid),
      .burst_beat_pop_o    (burst_beat_pop),
      .cmpl_req_i          (cmpl_req_i),
      .cmpl_req_valid_i    (cmpl_req_valid_i),
      .cmpl_req_ready_o    (cmpl_req_ready_o),
      .cmpl_rsp_o          (cmpl_rsp_o),
      .cmpl_rsp_valid_o    (cmpl_rsp_valid_o),
      .signal_note_o       (signal_note_o),
      .signal_note_valid_o (signal_note_valid_o),
      .job_busy_o          (job_busy_o),
      .err_o               (err_o),
      .err_valid_o         (err_valid_o),
      .err_ready_i         (err_ready_i),
      .job_kill_next_i     (job_kill_next_i),
      .beat_o              (beat_o)
  );

endmodule
