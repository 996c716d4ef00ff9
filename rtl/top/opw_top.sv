// =============================================================================
// opw_top.sv : Opuwo-DBA top level
// =============================================================================

module opw_top
  import opw_pkg::*;
#(
`ifdef OPW_LAYOUT
    parameter opw_cfg_t Cfg = OpwLayoutCfg
`else
    parameter opw_cfg_t Cfg = OpwDefaultCfg
`endif
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // AXI4-Lite slave
    input  logic [AxilAddrWidth-1:0] s_axil_awaddr,
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [AxilDataWidth-1:0] s_axil_wdata,
    input  logic [AxilStrbWidth-1:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    output logic [              1:0] s_axil_bresp,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    input  logic [AxilAddrWidth-1:0] s_axil_araddr,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    output logic [AxilDataWidth-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    // AXI4 master
    output logic [   AxiIdWidth-1:0] m_axi_awid,
    output logic [ AxiAddrWidth-1:0] m_axi_awaddr,
    output logic [              7:0] m_axi_awlen,
    output logic [              2:0] m_axi_awsize,
    output logic [              1:0] m_axi_awburst,
    output logic [   PasidWidth-1:0] m_axi_awuser,
    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,
    output logic [ AxiDataWidth-1:0] m_axi_wdata,
    output logic [ AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    input  logic [   AxiIdWidth-1:0] m_axi_bid,
    input  logic [              1:0] m_axi_bresp,
    input  logic                     m_axi_bvalid,
    output logic                     m_axi_bready,
    output logic [   AxiIdWidth-1:0] m_axi_arid,
    output logic [ AxiAddrWidth-1:0] m_axi_araddr,
    output logic [              7:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic [   PasidWidth-1:0] m_axi_aruser,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic [   AxiIdWidth-1:0] m_axi_rid,
    input  logic [ AxiDataWidth-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,
    // interrupt
    output logic                     irq_o
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n;

  opw_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Nets
  // ===========================================================================

  // registers and queues
  doorbell_t                        doorbell;
  logic                             doorbell_valid;
  logic                             doorbell_ready;
  qreg_req_t                        qreg_req;
  logic                             qreg_req_valid;
  logic                             qreg_req_ready;
  qreg_rsp_t                        qreg_rsp;
  logic                             qreg_rsp_valid;
  logic                             enable;
  logic           [           31:0] backoff;
  logic           [           31:0] poll_interval;
  err_event_t                       err_event;
  logic                             err_event_valid;
  logic                             err_event_ready;
  perf_event_t                      cmdq_perf;
  perf_event_t                      perf;
  logic                             cmdq_busy;
  logic                             busy;

  // opw_cmdq clients
  rd_ctrl_req_t                     fetch_req;
  logic                             fetch_req_valid;
  logic                             fetch_req_ready;
  rd_ctrl_rsp_t                     fetch_rsp;
  logic                             fetch_rsp_valid;
  logic                             fetch_rsp_ready;
  rd_ctrl_req_t                     signal_req;
  logic                             signal_req_valid;
  logic                             signal_req_ready;
  rd_ctrl_rsp_t                     signal_rsp;
  logic                             signal_rsp_valid;
  logic                             signal_rsp_ready;
  wr_ctrl_req_t                     cmdq_wr_req;
  logic                             cmdq_wr_req_valid;
  logic                             cmdq_wr_req_ready;
  wr_ctrl_rsp_t                     cmdq_wr_rsp;
  logic                             cmdq_wr_rsp_valid;
  logic                             cmdq_wr_rsp_ready;
  addr_t                            signal_note;
  logic                             signal_note_valid;

  // opw_cmdq and opw_sched
  launch_t                          launch;
  logic                             launch_valid;
  logic                             launch_ready;
  retire_t                          retire;
  logic                             retire_valid;
  logic                             retire_ready;
  queue_id_t                        abort_queue;
  status_e                          abort_code;
  logic                             abort_valid;
  logic                             abort_ready;
  job_mask_t                        job_kill;

  // opw_sched clients
  rd_ctrl_req_t                     sched_rd_req;
  logic                             sched_rd_req_valid;
  logic                             sched_rd_req_ready;
  rd_ctrl_rsp_t                     sched_rd_rsp;
  logic                             sched_rd_rsp_valid;
  logic                             sched_rd_rsp_ready;
  wr_ctrl_req_t                     sched_wr_req;
  logic                             sched_wr_req_valid;
  logic                             sched_wr_req_ready;
  wr_ctrl_rsp_t                     sched_wr_rsp;
  logic                             sched_wr_rsp_valid;
  logic                             sched_wr_rsp_ready;
  cmpl_req_t                        cmpl_req;
  logic                             cmpl_req_valid;
  logic                             cmpl_req_ready;
  cmpl_rsp_t                        cmpl_rsp;
  logic                             cmpl_rsp_valid;
  job_mask_t                        wr_busy;
  job_mask_t                        rd_busy;

  // engine commands
  scan_cmd_t                        scan_cmd;
  logic                             scan_cmd_valid;
  logic                             scan_cmd_ready;
  engine_done_t                     scan_done;
  logic                             scan_done_valid;
  norm_cmd_t                        norm_cmd;
  logic                             norm_cmd_valid;
  logic                             norm_cmd_ready;
  engine_done_t                     norm_done;
  logic                             norm_done_valid;
  bsort_cmd_t                       bsort_cmd;
  logic                             bsort_cmd_valid;
  logic                             bsort_cmd_ready;
  engine_done_t                     bsort_done;
  logic                             bsort_done_valid;
  merge_cmd_t     [            1:0] merge_cmd;
  logic           [            1:0] merge_cmd_valid;
  logic           [            1:0] merge_cmd_ready;
  merge_leaf_t    [            1:0] merge_leaf;
  logic           [            1:0] merge_leaf_valid;
  logic           [            1:0] merge_leaf_ready;
  engine_done_t   [            1:0] merge_done;
  logic           [            1:0] merge_done_valid;

  // job errors
  job_err_t                         rd_err;
  logic                             rd_err_valid;
  logic                             rd_err_ready;
  job_err_t                         wr_err;
  logic                             wr_err_valid;
  logic                             wr_err_ready;
  job_err_t                         spm_err;
  logic                             spm_err_valid;
  logic                             spm_err_ready;

  // record path
  col_beat_t                        col;
  logic                             col_valid;
  logic                             col_ready;
  set_token_t                       half;
  logic                             half_valid;
  logic                             half_ready;
  logic                             half_free;
  set_token_t                       merge0_token;
  logic                             merge0_token_valid;
  logic                             merge0_token_ready;
  logic                             merge0_out_free;
  set_token_t                       merge1_token;
  logic                             merge1_token_valid;
  rd_bulk_req_t   [            1:0] refill_req;
  logic           [            1:0] refill_req_valid;
  logic           [            1:0] refill_req_ready;
  rd_bulk_rsp_t   [            1:0] refill_rsp;
  logic           [            1:0] refill_rsp_valid;
  logic           [            1:0] refill_rsp_ready;

  // run positions of a suspended merge pass
  tree_pos_t      [            1:0] leaf_position;
  merge_ways_t    [            1:0] leaf_ways;

  // write streams
  stream_cfg_t    [ NumStreams-1:0] stream_cfg;
  logic           [ NumStreams-1:0] stream_cfg_valid;
  stream_status_t [ NumStreams-1:0] stream_status;
  slot_beat_t     [ NumStreams-1:0] stream;
  logic           [ NumStreams-1:0] stream_valid;
  logic           [ NumStreams-1:0] stream_ready;

  // scratchpad
  spm_req_t       [NumSpmPorts-1:0] spm_req;
  logic           [NumSpmPorts-1:0] spm_req_valid;
  logic           [NumSpmPorts-1:0] spm_req_ready;
  spm_rsp_t       [NumSpmPorts-1:0] spm_rsp;
  logic           [NumSpmPorts-1:0] spm_rsp_valid;
  logic                             spm_corrected;

  // merge outputs
  slot_beat_t                       merge0_stream;
  logic                             merge0_stream_valid;
  slot_beat_t                       merge1_stream;
  logic                             merge1_stream_valid;

  // scratchpad users
  spm_req_t                         merge0_rd_req;
  logic                             merge0_rd_req_valid;
  spm_req_t                         merge0_wr_req;
  logic                             merge0_wr_req_valid;
  spm_req_t                         merge1_rd_req;
  logic                             merge1_rd_req_valid;
  spm_req_t                         merge1_wr_req;
  logic                             merge1_wr_req_valid;
  spm_req_t                         bsort_spm_req;
  logic                             bsort_spm_req_valid;

  // filter
  filt_cmd_t                        filt_cmd;
  logic                             filt_cmd_valid;
  logic                             filt_cmd_ready;
  engine_done_t                     filt_done;
  logic                             filt_done_valid;
  rd_ctrl_req_t                     filt_rd_req;
  logic                             filt_rd_req_valid;
  logic                             filt_rd_req_ready;
  rd_ctrl_rsp_t                     filt_rd_rsp;
  logic                             filt_rd_rsp_valid;
  logic                             filt_rd_rsp_ready;
  col_beat_t                        norm_col;
  logic           [            1:0] norm_col_valid;
  logic           [            1:0] norm_col_ready;
  slot_beat_t     [            1:0] norm_rec;
  logic           [            1:0] norm_rec_valid;
  logic           [            1:0] norm_rec_ready;
  rec_dest_e                        rec_dest;
  logic                             rec_raw;
  slot_beat_t                       engine_rec;
  logic           [            2:0] engine_rec_valid;
  logic           [            2:0] engine_rec_ready;

  // partitioner
  part_cmd_t                        part_cmd;
  logic                             part_cmd_valid;
  logic                             part_cmd_ready;
  part_done_t                       part_done;
  logic                             part_done_valid;
  spm_req_t                         part_rd_req;
  logic                             part_rd_req_valid;
  spm_req_t                         part_wr_req;
  logic                             part_wr_req_valid;
  wr_burst_t                        part_aw;
  logic                             part_aw_valid;
  logic                             part_aw_ready;
  wr_beat_t                         part_w;
  logic                             part_w_valid;
  logic                             part_w_ready;

  // hash join
  hjoin_cmd_t                       hjoin_cmd;
  logic                             hjoin_cmd_valid;
  logic                             hjoin_cmd_ready;
  engine_done_t                     hjoin_done;
  logic                             hjoin_done_valid;
  addr_t                            hjoin_done_addr;
  slot_beat_t                       join_stream;
  logic                             join_stream_valid;
  spm_req_t                         hjoin_wr_req;
  logic                             hjoin_wr_req_valid;
  spm_req_t       [            7:0] hjoin_rd_req;
  logic           [            7:0] hjoin_rd_req_valid;
  rd_bulk_req_t                     chain_rd_req;
  logic                             chain_rd_req_valid;
  logic                             chain_rd_req_ready;
  rd_bulk_rsp_t                     chain_rd_rsp;
  logic                             chain_rd_rsp_valid;
  logic                             chain_rd_rsp_ready;
  wr_ctrl_req_t                     chain_wr_req;
  logic                             chain_wr_req_valid;
  logic                             chain_wr_req_ready;
  wr_ctrl_rsp_t                     chain_wr_rsp;
  logic                             chain_wr_rsp_valid;
  logic                             chain_wr_rsp_ready;

  // AXI4 channels
  axi_ax_t                          ar;
  axi_r_t                           r;
  axi_ax_t                          aw;
  axi_w_t                           w;
  axi_b_t                           b;
  logic                             rd_beat;
  logic                             wr_beat;

  // ===========================================================================
  // Registers
  // ===========================================================================

  assign busy = cmdq_busy || (wr_busy != '0);

  always_comb begin
    perf         = cmdq_perf;
    perf.rd_beat = rd_beat;
    perf.wr_beat = wr_beat;
  end

  opw_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i              (clk_i),
      .rst_sync_ni        (rst_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .doorbell_o         (doorbell),
      .doorbell_valid_o   (doorbell_valid),
      .doorbell_ready_i   (doorbell_ready),
      .qreg_req_o         (qreg_req),
      .qreg_req_valid_o   (qreg_req_valid),
      .qreg_req_ready_i   (qreg_req_ready),
      .qreg_rsp_i         (qreg_rsp),
      .qreg_rsp_valid_i   (qreg_rsp_valid),
      .enable_o           (enable),
      .backoff_o          (backoff),
      .poll_interval_o    (poll_interval),
      .err_event_i        (err_event),
      .err_event_valid_i  (err_event_valid),
      .err_event_ready_o  (err_event_ready),
      .ecc_corrected_i    (spm_corrected),
      .ecc_uncorrectable_i(spm_err_valid && spm_err_ready),
      .perf_i             (perf),
      .busy_i             (busy),
      .irq_o              (irq_o)
  );

  // ===========================================================================
  // Command queues and scheduler
  // ===========================================================================

  opw_cmdq #(
      .Cfg(Cfg)
  ) u_cmdq (
      .clk_i              (clk_i),
      .rst_sync_ni        (rst_n),
      .enable_i           (enable),
      .backoff_i          (backoff),
      .poll_interval_i    (poll_interval),
      .doorbell_i         (doorbell),
      .doorbell_valid_i   (doorbell_valid),
      .doorbell_ready_o   (doorbell_ready),
      .qreg_req_i         (qreg_req),
      .qreg_req_valid_i   (qreg_req_valid),
      .qreg_req_ready_o   (qreg_req_ready),
      .qreg_rsp_o         (qreg_rsp),
      .qreg_rsp_valid_o   (qreg_rsp_valid),
      .err_event_o        (err_event),
      .err_event_valid_o  (err_event_valid),
      .err_event_ready_i  (err_event_ready),
      .fetch_req_o        (fetch_req),
      .fetch_req_valid_o  (fetch_req_valid),
      .fetch_req_ready_i  (fetch_req_ready),
      .fetch_rsp_i        (fetch_rsp),
      .fetch_rsp_valid_i  (fetch_rsp_valid),
      .fetch_rsp_ready_o  (fetch_rsp_ready),
      .signal_req_o       (signal_req),
      .signal_req_valid_o (signal_req_valid),
      .signal_req_ready_i (signal_req_ready),
      .signal_rsp_i       (signal_rsp),
      .signal_rsp_valid_i (signal_rsp_valid),
      .signal_rsp_ready_o (signal_rsp_ready),
      .wr_req_o           (cmdq_wr_req),
      .wr_req_valid_o     (cmdq_wr_req_valid),
      .wr_req_ready_i     (cmdq_wr_req_ready),
      .wr_rsp_i           (cmdq_wr_rsp),
      .wr_rsp_valid_i     (cmdq_wr_rsp_valid),
      .wr_rsp_ready_o     (cmdq_wr_rsp_ready),
      .signal_note_i      (signal_note),
      .signal_note_valid_i(signal_note_valid),
      .launch_o           (launch),
      .launch_valid_o     (launch_valid),
      .launch_ready_i     (launch_ready),
      .retire_i           (retire),
      .retire_valid_i     (retire_valid),
      .retire_ready_o     (retire_ready),
      .abort_queue_o      (abort_queue),
      .abort_code_o       (abort_code),
      .abort_valid_o      (abort_valid),
      .abort_ready_i      (abort_ready),
      .perf_o             (cmdq_perf),
      .busy_o             (cmdq_busy)
  );

  opw_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i              (clk_i),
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
      .rd_req_o           (sched_rd_req),
      .rd_req_valid_o     (sched_rd_req_valid),
      .rd_req_ready_i     (sched_rd_req_ready),
      .rd_rsp_i           (sched_rd_rsp),
      .rd_rsp_valid_i     (sched_rd_rsp_valid),
      .rd_rsp_ready_o     (sched_rd_rsp_ready),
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
      .rec_raw_o          (rec_raw),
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
      .hjoin_done_addr_i  (hjoin_done_addr),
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
      .wr_req_o           (sched_wr_req),
      .wr_req_valid_o     (sched_wr_req_valid),
      .wr_req_ready_i     (sched_wr_req_ready),
      .wr_rsp_i           (sched_wr_rsp),
      .wr_rsp_valid_i     (sched_wr_rsp_valid),
      .wr_rsp_ready_o     (sched_wr_rsp_ready),
      .cmpl_req_o         (cmpl_req),
      .cmpl_req_valid_o   (cmpl_req_valid),
      .cmpl_req_ready_i   (cmpl_req_ready),
      .cmpl_rsp_i         (cmpl_rsp),
      .cmpl_rsp_valid_i   (cmpl_rsp_valid),
      .wr_busy_i          (wr_busy),
      .rd_busy_i          (rd_busy)
  );

  // ===========================================================================
  // Read and write DMA
  // ===========================================================================

  opw_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_n),
      .ar_o              (ar),
      .ar_valid_o        (m_axi_arvalid),
      .ar_ready_i        (m_axi_arready),
      .r_i               (r),
      .r_valid_i         (m_axi_rvalid),
      .r_ready_o         (m_axi_rready),
      .fetch_req_i       (fetch_req),
      .fetch_req_valid_i (fetch_req_valid),
      .fetch_req_ready_o (fetch_req_ready),
      .fetch_rsp_o       (fetch_rsp),
      .fetch_rsp_valid_o (fetch_rsp_valid),
      .fetch_rsp_ready_i (fetch_rsp_ready),
      .signal_req_i      (signal_req),
      .signal_req_valid_i(signal_req_valid),
      .signal_req_ready_o(signal_req_ready),
      .signal_rsp_o      (signal_rsp),
      .signal_rsp_valid_o(signal_rsp_valid),
      .signal_rsp_ready_i(signal_rsp_ready),
      .sched_req_i       (sched_rd_req),
      .sched_req_valid_i (sched_rd_req_valid),
      .sched_req_ready_o (sched_rd_req_ready),
      .sched_rsp_o       (sched_rd_rsp),
      .sched_rsp_valid_o (sched_rd_rsp_valid),
      .sched_rsp_ready_i (sched_rd_rsp_ready),
      .scan_cmd_i        (scan_cmd),
      .scan_cmd_valid_i  (scan_cmd_valid),
      .scan_cmd_ready_o  (scan_cmd_ready),
      .col_o             (col),
      .col_valid_o       (col_valid),
      .col_ready_i       (col_ready),
      .scan_done_o       (scan_done),
      .scan_done_valid_o (scan_done_valid),
      .refill_req_i      (refill_req),
      .refill_req_valid_i(refill_req_valid),
      .refill_req_ready_o(refill_req_ready),
      .refill_rsp_o      (refill_rsp),
      .refill_rsp_valid_o(refill_rsp_valid),
      .refill_rsp_ready_i(refill_rsp_ready),
      .chain_req_i       (chain_rd_req),
      .chain_req_valid_i (chain_rd_req_valid),
      .chain_req_ready_o (chain_rd_req_ready),
      .chain_rsp_o       (chain_rd_rsp),
      .chain_rsp_valid_o (chain_rd_rsp_valid),
      .chain_rsp_ready_i (chain_rd_rsp_ready),
      .err_o             (rd_err),
      .err_valid_o       (rd_err_valid),
      .err_ready_i       (rd_err_ready),
      .job_kill_next_i   (job_kill),
      .job_busy_o        (rd_busy),
      .beat_o            (rd_beat)
  );

  // Partition output goes through the burst client, so its stream stays idle
  always_comb begin
    stream                     = '0;
    stream_valid               = '0;
    stream[StreamMerge0]       = merge0_stream;
    stream_valid[StreamMerge0] = merge0_stream_valid;
    stream[StreamMerge1]       = merge1_stream;
    stream_valid[StreamMerge1] = merge1_stream_valid;
    stream[StreamJoin]         = join_stream;
    stream_valid[StreamJoin]   = join_stream_valid;
  end

  opw_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk_i              (clk_i),
      .rst_sync_ni        (rst_n),
      .aw_o               (aw),
      .aw_valid_o         (m_axi_awvalid),
      .aw_ready_i         (m_axi_awready),
      .w_o                (w),
      .w_valid_o          (m_axi_wvalid),
      .w_ready_i          (m_axi_wready),
      .b_i                (b),
      .b_valid_i          (m_axi_bvalid),
      .b_ready_o          (m_axi_bready),
      .stream_cfg_i       (stream_cfg),
      .stream_cfg_valid_i (stream_cfg_valid),
      .stream_i           (stream),
      .stream_valid_i     (stream_valid),
      .stream_ready_o     (stream_ready),
      .stream_status_o    (stream_status),
      .cmdq_req_i         (cmdq_wr_req),
      .cmdq_req_valid_i   (cmdq_wr_req_valid),
      .cmdq_req_ready_o   (cmdq_wr_req_ready),
      .cmdq_rsp_o         (cmdq_wr_rsp),
      .cmdq_rsp_valid_o   (cmdq_wr_rsp_valid),
      .cmdq_rsp_ready_i   (cmdq_wr_rsp_ready),
      .sched_req_i        (sched_wr_req),
      .sched_req_valid_i  (sched_wr_req_valid),
      .sched_req_ready_o  (sched_wr_req_ready),
      .sched_rsp_o        (sched_wr_rsp),
      .sched_rsp_valid_o  (sched_wr_rsp_valid),
      .sched_rsp_ready_i  (sched_wr_rsp_ready),
      .chain_req_i        (chain_wr_req),
      .chain_req_valid_i  (chain_wr_req_valid),
      .chain_req_ready_o  (chain_wr_req_ready),
      .chain_rsp_o        (chain_wr_rsp),
      .chain_rsp_valid_o  (chain_wr_rsp_valid),
      .chain_rsp_ready_i  (chain_wr_rsp_ready),
      .part_aw_i          (part_aw),
      .part_aw_valid_i    (part_aw_valid),
      .part_aw_ready_o    (part_aw_ready),
      .part_w_i           (part_w),
      .part_w_valid_i     (part_w_valid),
      .part_w_ready_o     (part_w_ready),
      .cmpl_req_i         (cmpl_req),
      .cmpl_req_valid_i   (cmpl_req_valid),
      .cmpl_req_ready_o   (cmpl_req_ready),
      .cmpl_rsp_o         (cmpl_rsp),
      .cmpl_rsp_valid_o   (cmpl_rsp_valid),
      .signal_note_o      (signal_note),
      .signal_note_valid_o(signal_note_valid),
      .job_busy_o         (wr_busy),
      .err_o              (wr_err),
      .err_valid_o        (wr_err_valid),
      .err_ready_i        (wr_err_ready),
      .job_kill_next_i    (job_kill),
      .beat_o             (wr_beat)
  );

  // ===========================================================================
  // AXI4 port
  // ===========================================================================

  assign m_axi_arid    = ar.id;
  assign m_axi_araddr  = ar.addr;
  assign m_axi_arlen   = ar.len;
  assign m_axi_arsize  = ar.size;
  assign m_axi_arburst = ar.burst;
  assign m_axi_aruser  = ar.user;

  assign r.id          = m_axi_rid;
  assign r.data        = m_axi_rdata;
  assign r.resp        = m_axi_rresp;
  assign r.last        = m_axi_rlast;

  assign m_axi_awid    = aw.id;
  assign m_axi_awaddr  = aw.addr;
  assign m_axi_awlen   = aw.len;
  assign m_axi_awsize  = aw.size;
  assign m_axi_awburst = aw.burst;
  assign m_axi_awuser  = aw.user;

  assign m_axi_wdata   = w.data;
  assign m_axi_wstrb   = w.strb;
  assign m_axi_wlast   = w.last;

  assign b.id          = m_axi_bid;
  assign b.resp        = m_axi_bresp;

  // ===========================================================================
  // Scratchpad
  // ===========================================================================

  always_comb begin
    for (int port = 0; port < NumSpmPorts; port++) spm_req[port] = '0;
    spm_req_valid             = '0;
    spm_req[SpmBsortW]        = bsort_spm_req;
    spm_req_valid[SpmBsortW]  = bsort_spm_req_valid;
    spm_req[SpmMerge0R]       = merge0_rd_req;
    spm_req_valid[SpmMerge0R] = merge0_rd_req_valid;
    spm_req[SpmMerge0W]       = merge0_wr_req;
    spm_req_valid[SpmMerge0W] = merge0_wr_req_valid;
    spm_req[SpmMerge1R]       = merge1_rd_req;
    spm_req_valid[SpmMerge1R] = merge1_rd_req_valid;
    spm_req[SpmMerge1W]       = merge1_wr_req;
    spm_req_valid[SpmMerge1W] = merge1_wr_req_valid;
    spm_req[SpmPartR]         = part_rd_req;
    spm_req_valid[SpmPartR]   = part_rd_req_valid;
    spm_req[SpmPartW]         = part_wr_req;
    spm_req_valid[SpmPartW]   = part_wr_req_valid;
    spm_req[SpmHjoinW]        = hjoin_wr_req;
    spm_req_valid[SpmHjoinW]  = hjoin_wr_req_valid;
    for (int port = 0; port < 8; port++) begin
      spm_req[SpmHjoinR0+port]       = hjoin_rd_req[port];
      spm_req_valid[SpmHjoinR0+port] = hjoin_rd_req_valid[port];
    end
  end

  opw_spm #(
      .Cfg(Cfg)
  ) u_spm (
      .clk_i      (clk_i),
      .rst_sync_ni(rst_n),
      .req_i      (spm_req),
      .req_valid_i(spm_req_valid),
      .req_ready_o(spm_req_ready),
      .rsp_o      (spm_rsp),
      .rsp_valid_o(spm_rsp_valid),
      .corrected_o(spm_corrected),
      .err_o      (spm_err),
      .err_valid_o(spm_err_valid),
      .err_ready_i(spm_err_ready)
  );

  // ===========================================================================
  // Run generation engines
  // ===========================================================================

  opw_norm #(
      .Cfg(Cfg)
  ) u_norm (
      .clk_i          (clk_i),
      .rst_sync_ni    (rst_n),
      .cmd_i          (norm_cmd),
      .cmd_valid_i    (norm_cmd_valid),
      .cmd_ready_o    (norm_cmd_ready),
      .done_o         (norm_done),
      .done_valid_o   (norm_done_valid),
      .col_i          (norm_col),
      .col_valid_i    (norm_col_valid[0]),
      .col_ready_o    (norm_col_ready[0]),
      .rec_o          (norm_rec[0]),
      .rec_valid_o    (norm_rec_valid[0]),
      .rec_ready_i    (norm_rec_ready[0]),
      .job_kill_next_i(job_kill)
  );

  // Record scans of partitions bypass the normalizer
  opw_sched_records u_records (
      .clk_i          (clk_i),
      .rst_sync_ni    (rst_n),
      .col_i          (norm_col),
      .col_valid_i    (norm_col_valid[1]),
      .col_ready_o    (norm_col_ready[1]),
      .rec_o          (norm_rec[1]),
      .rec_valid_o    (norm_rec_valid[1]),
      .rec_ready_i    (norm_rec_ready[1]),
      .job_kill_next_i(job_kill)
  );

  opw_filt #(
      .Cfg(Cfg)
  ) u_filt (
      .clk_i          (clk_i),
      .rst_sync_ni    (rst_n),
      .cmd_i          (filt_cmd),
      .cmd_valid_i    (filt_cmd_valid),
      .cmd_ready_o    (filt_cmd_ready),
      .done_o         (filt_done),
      .done_valid_o   (filt_done_valid),
      .rd_req_o       (filt_rd_req),
      .rd_req_valid_o (filt_rd_req_valid),
      .rd_req_ready_i (filt_rd_req_ready),
      .rd_rsp_i       (filt_rd_rsp),
      .rd_rsp_valid_i (filt_rd_rsp_valid),
      .rd_rsp_ready_o (filt_rd_rsp_ready),
      .dest_i         (rec_dest),
      .raw_i          (rec_raw),
      .col_i          (col),
      .col_valid_i    (col_valid),
      .col_ready_o    (col_ready),
      .col_o          (norm_col),
      .col_valid_o    (norm_col_valid),
      .col_ready_i    (norm_col_ready),
      .rec_i          (norm_rec),
      .rec_valid_i    (norm_rec_valid),
      .rec_ready_o    (norm_rec_ready),
      .rec_o          (engine_rec),
      .rec_valid_o    (engine_rec_valid),
      .rec_ready_i    (engine_rec_ready),
      .job_kill_next_i(job_kill)
  );

  opw_bsort #(
      .Cfg(Cfg)
  ) u_bsort (
      .clk_i          (clk_i),
      .rst_sync_ni    (rst_n),
      .cmd_i          (bsort_cmd),
      .cmd_valid_i    (bsort_cmd_valid),
      .cmd_ready_o    (bsort_cmd_ready),
      .done_o         (bsort_done),
      .done_valid_o   (bsort_done_valid),
      .rec_i          (engine_rec),
      .rec_valid_i    (engine_rec_valid[RecToBsort]),
      .rec_ready_o    (engine_rec_ready[RecToBsort]),
      .spm_req_o      (bsort_spm_req),
      .spm_req_valid_o(bsort_spm_req_valid),
      .spm_req_ready_i(spm_req_ready[SpmBsortW]),
      .half_o         (half),
      .half_valid_o   (half_valid),
      .half_ready_i   (half_ready),
      .half_free_i    (half_free),
      .job_kill_next_i(job_kill)
  );

  // ===========================================================================
  // Merge trees
  // ===========================================================================

  opw_merge #(
      .Cfg(Cfg)
  ) u_merge0 (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_n),
      .cmd_i             (merge_cmd[0]),
      .cmd_valid_i       (merge_cmd_valid[0]),
      .cmd_ready_o       (merge_cmd_ready[0]),
      .leaf_i            (merge_leaf[0]),
      .leaf_valid_i      (merge_leaf_valid[0]),
      .leaf_ready_o      (merge_leaf_ready[0]),
      .done_o            (merge_done[0]),
      .done_valid_o      (merge_done_valid[0]),
      .in_token_i        (half),
      .in_token_valid_i  (half_valid),
      .in_token_ready_o  (half_ready),
      .in_free_o         (half_free),
      .out_token_o       (merge0_token),
      .out_token_valid_o (merge0_token_valid),
      .out_token_ready_i (merge0_token_ready),
      .out_free_i        (merge0_out_free),
      .spm_rd_req_o      (merge0_rd_req),
      .spm_rd_req_valid_o(merge0_rd_req_valid),
      .spm_rd_req_ready_i(spm_req_ready[SpmMerge0R]),
      .spm_rd_rsp_i      (spm_rsp[SpmMerge0R]),
      .spm_rd_rsp_valid_i(spm_rsp_valid[SpmMerge0R]),
      .spm_wr_req_o      (merge0_wr_req),
      .spm_wr_req_valid_o(merge0_wr_req_valid),
      .spm_wr_req_ready_i(spm_req_ready[SpmMerge0W]),
      .refill_req_o      (refill_req[0]),
      .refill_req_valid_o(refill_req_valid[0]),
      .refill_req_ready_i(refill_req_ready[0]),
      .refill_rsp_i      (refill_rsp[0]),
      .refill_rsp_valid_i(refill_rsp_valid[0]),
      .refill_rsp_ready_o(refill_rsp_ready[0]),
      .stream_o          (merge0_stream),
      .stream_valid_o    (merge0_stream_valid),
      .stream_ready_i    (stream_ready[StreamMerge0]),
      .job_kill_next_i   (job_kill),
      .leaf_position_o   (leaf_position[0]),
      .leaf_ways_o       (leaf_ways[0])
  );

  // merge1 is the last tree of run generation and always writes to the
  // stream, so its output tokens have no consumer
  opw_merge #(
      .Cfg(Cfg)
  ) u_merge1 (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_n),
      .cmd_i             (merge_cmd[1]),
      .cmd_valid_i       (merge_cmd_valid[1]),
      .cmd_ready_o       (merge_cmd_ready[1]),
      .leaf_i            (merge_leaf[1]),
      .leaf_valid_i      (merge_leaf_valid[1]),
      .leaf_ready_o      (merge_leaf_ready[1]),
      .done_o            (merge_done[1]),
      .done_valid_o      (merge_done_valid[1]),
      .in_token_i        (merge0_token),
      .in_token_valid_i  (merge0_token_valid),
      .in_token_ready_o  (merge0_token_ready),
      .in_free_o         (merge0_out_free),
      .out_token_o       (merge1_token),
      .out_token_valid_o (merge1_token_valid),
      .out_token_ready_i (1'b1),
      .out_free_i        (1'b0),
      .spm_rd_req_o      (merge1_rd_req),
      .spm_rd_req_valid_o(merge1_rd_req_valid),
      .spm_rd_req_ready_i(spm_req_ready[SpmMerge1R]),
      .spm_rd_rsp_i      (spm_rsp[SpmMerge1R]),
      .spm_rd_rsp_valid_i(spm_rsp_valid[SpmMerge1R]),
      .spm_wr_req_o      (merge1_wr_req),
      .spm_wr_req_valid_o(merge1_wr_req_valid),
      .spm_wr_req_ready_i(spm_req_ready[SpmMerge1W]),
      .refill_req_o      (refill_req[1]),
      .refill_req_valid_o(refill_req_valid[1]),
      .refill_req_ready_i(refill_req_ready[1]),
      .refill_rsp_i      (refill_rsp[1]),
      .refill_rsp_valid_i(refill_rsp_valid[1]),
      .refill_rsp_ready_o(refill_rsp_ready[1]),
      .stream_o          (merge1_stream),
      .stream_valid_o    (merge1_stream_valid),
      .stream_ready_i    (stream_ready[StreamMerge1]),
      .job_kill_next_i   (job_kill),
      .leaf_position_o   (leaf_position[1]),
      .leaf_ways_o       (leaf_ways[1])
  );

  // ===========================================================================
  // Partitioner and hash join
  // ===========================================================================

  opw_part #(
      .Cfg(Cfg)
  ) u_part (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_n),
      .cmd_i             (part_cmd),
      .cmd_valid_i       (part_cmd_valid),
      .cmd_ready_o       (part_cmd_ready),
      .done_o            (part_done),
      .done_valid_o      (part_done_valid),
      .rec_i             (engine_rec),
      .rec_valid_i       (engine_rec_valid[RecToPart]),
      .rec_ready_o       (engine_rec_ready[RecToPart]),
      .spm_wr_req_o      (part_wr_req),
      .spm_wr_req_valid_o(part_wr_req_valid),
      .spm_wr_req_ready_i(spm_req_ready[SpmPartW]),
      .spm_rd_req_o      (part_rd_req),
      .spm_rd_req_valid_o(part_rd_req_valid),
      .spm_rd_req_ready_i(spm_req_ready[SpmPartR]),
      .spm_rd_rsp_i      (spm_rsp[SpmPartR]),
      .spm_rd_rsp_valid_i(spm_rsp_valid[SpmPartR]),
      .wr_aw_o           (part_aw),
      .wr_aw_valid_o     (part_aw_valid),
      .wr_aw_ready_i     (part_aw_ready),
      .wr_w_o            (part_w),
      .wr_w_valid_o      (part_w_valid),
      .wr_w_ready_i      (part_w_ready),
      .job_kill_next_i   (job_kill)
  );

  opw_hjoin #(
      .Cfg(Cfg)
  ) u_hjoin (
      .clk_i               (clk_i),
      .rst_sync_ni         (rst_n),
      .cmd_i               (hjoin_cmd),
      .cmd_valid_i         (hjoin_cmd_valid),
      .cmd_ready_o         (hjoin_cmd_ready),
      .done_o              (hjoin_done),
      .done_valid_o        (hjoin_done_valid),
      .done_addr_o         (hjoin_done_addr),
      .rec_i               (engine_rec),
      .rec_valid_i         (engine_rec_valid[RecToHjoin]),
      .rec_ready_o         (engine_rec_ready[RecToHjoin]),
      .stream_o            (join_stream),
      .stream_valid_o      (join_stream_valid),
      .stream_ready_i      (stream_ready[StreamJoin]),
      .spm_wr_req_o        (hjoin_wr_req),
      .spm_wr_req_valid_o  (hjoin_wr_req_valid),
      .spm_wr_req_ready_i  (spm_req_ready[SpmHjoinW]),
      .spm_rd_req_o        (hjoin_rd_req),
      .spm_rd_req_valid_o  (hjoin_rd_req_valid),
      .spm_rd_req_ready_i  (spm_req_ready[SpmHjoinR0+:8]),
      .spm_rd_rsp_i        (spm_rsp[SpmHjoinR0+:8]),
      .spm_rd_rsp_valid_i  (spm_rsp_valid[SpmHjoinR0+:8]),
      .chain_rd_req_o      (chain_rd_req),
      .chain_rd_req_valid_o(chain_rd_req_valid),
      .chain_rd_req_ready_i(chain_rd_req_ready),
      .chain_rd_rsp_i      (chain_rd_rsp),
      .chain_rd_rsp_valid_i(chain_rd_rsp_valid),
      .chain_rd_rsp_ready_o(chain_rd_rsp_ready),
      .chain_wr_req_o      (chain_wr_req),
      .chain_wr_req_valid_o(chain_wr_req_valid),
      .chain_wr_req_ready_i(chain_wr_req_ready),
      .chain_wr_rsp_i      (chain_wr_rsp),
      .chain_wr_rsp_valid_i(chain_wr_rsp_valid),
      .chain_wr_rsp_ready_o(chain_wr_rsp_ready),
      .job_kill_next_i     (job_kill)
  );

endmodule
