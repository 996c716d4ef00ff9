// =============================================================================
// opw_rd.sv : Read DMA with per-client reorder buffer
// =============================================================================

module opw_rd
  import opw_pkg::*;
  import opw_rd_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic               clk_i,
    input  logic               rst_sync_ni,
    // AXI4 read channels
    output axi_ax_t            ar_o,
    output logic               ar_valid_o,
    input  logic               ar_ready_i,
    input  axi_r_t             r_i,
    input  logic               r_valid_i,
    output logic               r_ready_o,
    // opw_cmdq packet fetch client
    input  rd_ctrl_req_t       fetch_req_i,
    input  logic               fetch_req_valid_i,
    output logic               fetch_req_ready_o,
    output rd_ctrl_rsp_t       fetch_rsp_o,
    output logic               fetch_rsp_valid_o,
    input  logic               fetch_rsp_ready_i,
    // opw_cmdq signal client
    input  rd_ctrl_req_t       signal_req_i,
    input  logic               signal_req_valid_i,
    output logic               signal_req_ready_o,
    output rd_ctrl_rsp_t       signal_rsp_o,
    output logic               signal_rsp_valid_o,
    input  logic               signal_rsp_ready_i,
    // opw_sched control client
    input  rd_ctrl_req_t       sched_req_i,
    input  logic               sched_req_valid_i,
    output logic               sched_req_ready_o,
    output rd_ctrl_rsp_t       sched_rsp_o,
    output logic               sched_rsp_valid_o,
    input  logic               sched_rsp_ready_i,
    // scan engine
    input  scan_cmd_t          scan_cmd_i,
    input  logic               scan_cmd_valid_i,
    output logic               scan_cmd_ready_o,
    output col_beat_t          col_o,
    output logic               col_valid_o,
    input  logic               col_ready_i,
    output engine_done_t       scan_done_o,
    output logic               scan_done_valid_o,
    // merge refill clients (merge0, merge1)
    input  rd_bulk_req_t [1:0] refill_req_i,
    input  logic         [1:0] refill_req_valid_i,
    output logic         [1:0] refill_req_ready_o,
    output rd_bulk_rsp_t [1:0] refill_rsp_o,
    output logic         [1:0] refill_rsp_valid_o,
    input  logic         [1:0] refill_rsp_ready_i,
    // hash-join chain reader
    input  rd_bulk_req_t       chain_req_i,
    input  logic               chain_req_valid_i,
    output logic               chain_req_ready_o,
    output rd_bulk_rsp_t       chain_rsp_o,
    output logic               chain_rsp_valid_o,
    input  logic               chain_rsp_ready_i,
    // errors and kill
    output job_err_t           err_o,
    output logic               err_valid_o,
    input  logic               err_ready_i,
    input  job_mask_t          job_kill_next_i,
    output job_mask_t          job_busy_o,
    output logic               beat_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned IdSched = 2;
  localparam int unsigned BulkLimit = Cfg.RdOutstanding - Cfg.RdFetchPool - 3 * RdCtrlBursts;

  if (Cfg.RdRobBeats / RdSlotBeats != RdNumSlots) begin : g_bad_rob
    $error("opw_rd needs one 16-beat reorder slot per read ID");
  end
  if (Cfg.RdFetchPool > RdSlotBeats || Cfg.RdFetchPool == 0) begin : g_bad_pool
    $error("opw_rd packet fetch pool must fit one slot");
  end
  if (BulkLimit < 1 || Cfg.RdScanCap + 2 * Cfg.RdRefillCap > RdNumSlots - RdNumCtrl) begin : g_bad_caps
    $error("opw_rd bulk caps exceed the bulk IDs");
  end
  if (RdGatherCap + RdCtrlKeep > Cfg.RdOutstanding || RdGatherCap < Cfg.RdScanCap) begin : g_bad_gather
    $error("opw_rd gather cap must lie between the scan cap and the shared pool");
  end

  // Open outputs of the library blocks are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // Client requests and burst splitters
  // ===========================================================================

  rd_ctrl_req_t [2:0] ctrl_req;
  logic         [2:0] ctrl_req_valid;
  logic         [2:0] ctrl_req_pop;

  job_mask_t          errored_q;
  job_mask_t          dead_jobs;

  assign dead_jobs = errored_q | job_kill_next_i;

  addr_t                    chain_addr;
  logic          [4:0]      chain_beats;
  logic                     chain_last;
  rd_bulk_meta_t            chain_meta;
  logic                     chain_valid;
  logic                     chain_take;

  addr_t         [1:0]      refill_addr;
  logic          [1:0][4:0] refill_beats;
  logic          [1:0]      refill_last;
  rd_bulk_meta_t [1:0]      refill_meta;
  logic          [1:0]      refill_valid;
  logic          [1:0]      refill_take;

  opw_rd_client #(
      .meta_t(rd_bulk_meta_t)
  ) u_client (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .dead_jobs_next_i  (dead_jobs),
      .fetch_req_i       (fetch_req_i),
      .fetch_req_valid_i (fetch_req_valid_i),
      .fetch_req_ready_o (fetch_req_ready_o),
      .signal_req_i      (signal_req_i),
      .signal_req_valid_i(signal_req_valid_i),
      .signal_req_ready_o(signal_req_ready_o),
      .sched_req_i       (sched_req_i),
      .sched_req_valid_i (sched_req_valid_i),
      .sched_req_ready_o (sched_req_ready_o),
      .chain_req_i       (chain_req_i),
      .chain_req_valid_i (chain_req_valid_i),
      .chain_req_ready_o (chain_req_ready_o),
      .refill_req_i      (refill_req_i),
      .refill_req_valid_i(refill_req_valid_i),
      .refill_req_ready_o(refill_req_ready_o),
      .ctrl_req_o        (ctrl_req),
      .ctrl_req_valid_o  (ctrl_req_valid),
      .ctrl_req_pop_i    (ctrl_req_pop),
      .chain_addr_o      (chain_addr),
      .chain_beats_o     (chain_beats),
      .chain_last_o      (chain_last),
      .chain_meta_o      (chain_meta),
      .chain_valid_o     (chain_valid),
      .chain_take_i      (chain_take),
      .refill_addr_o     (refill_addr),
      .refill_beats_o    (refill_beats),
      .refill_last_o     (refill_last),
      .refill_meta_o     (refill_meta),
      .refill_valid_o    (refill_valid),
      .refill_take_i     (refill_take)
  );

  // ===========================================================================
  // Scan engine
  // ===========================================================================

  addr_t                    scan_addr;
  logic    [           4:0] scan_beats;
  pasid_t                   scan_pasid;
  job_id_t                  scan_job;
  logic                     scan_valid;
  logic                     scan_take;
  beat_t                    scan_src;
  logic                     scan_src_valid;
  logic                     scan_src_ready;
  logic                     scan_drained;
  logic    [AxiDataWidth:0] rob_rdata;
  addr_t                    list_addr;
  logic    [           4:0] list_beats;
  logic                     list_valid;
  logic                     list_take;
  logic                     list_push;
  logic    [           3:0] scan_stream;
  logic                     scan_striped;
  logic                     scan_flush;
  logic                     scan_gather;
  logic    [           3:0] plan_stream;
  logic    [          16:0] plan_beats;
  logic                     plan_keep;
  logic                     plan_valid;
  logic                     plan_take;

  opw_rd_scan u_scan (
      .clk_i            (clk_i),
      .rst_sync_ni      (rst_sync_ni),
      .cmd_i            (scan_cmd_i),
      .cmd_valid_i      (scan_cmd_valid_i),
      .cmd_ready_o      (scan_cmd_ready_o),
      .col_o            (col_o),
      .col_valid_o      (col_valid_o),
      .col_ready_i      (col_ready_i),
      .done_o           (scan_done_o),
      .done_valid_o     (scan_done_valid_o),
      .burst_addr_o     (scan_addr),
      .burst_beats_o    (scan_beats),
      .burst_pasid_o    (scan_pasid),
      .burst_job_o      (scan_job),
      .burst_stream_o   (scan_stream),
      .burst_valid_o    (scan_valid),
      .burst_ready_i    (scan_take),
      .striped_o        (scan_striped),
      .flush_o          (scan_flush),
      .gather_o         (scan_gather),
      .plan_stream_o    (plan_stream),
      .plan_beats_o     (plan_beats),
      .plan_keep_o      (plan_keep),
      .plan_valid_o     (plan_valid),
      .plan_ready_i     (plan_take),
      .src_data_i       (scan_src),
      .src_valid_i      (scan_src_valid),
      .src_ready_o      (scan_src_ready),
      .list_addr_o      (list_addr),
      .list_beats_o     (list_beats),
      .list_valid_o     (list_valid),
      .list_ready_i     (list_take),
      .list_data_i      (rob_rdata[AxiDataWidth-1:0]),
      .list_data_valid_i(list_push),
      .drained_i        (scan_drained),
      .job_kill_next_i  (job_kill_next_i),
      .job_error_i      (errored_q)
  );

  // ===========================================================================
  // Issue state
  // ===========================================================================

  logic          [   RdNumCtrl-1:0][4:0] ctrl_free;  // ring beats not yet reserved
  logic          [   RdNumCtrl-1:0][4:0] ctrl_out;  // bursts on the port
  logic          [RdCountWidth-1:0]      bulk_out;
  logic          [RdCountWidth-1:0]      scan_lent;
  logic                                  scan_lend;
  logic          [  RdNumSlots-1:0]      id_free;
  logic          [   RdNumBulk-1:0]      bulk_ready;

  rd_ctrl_meta_t [   RdNumCtrl-1:0]      ctrl_meta;
  logic          [   RdNumCtrl-1:0]      ctrl_meta_valid;
  logic          [   RdNumCtrl-1:0]      ctrl_meta_ready;
  logic          [   RdNumCtrl-1:0]      ctrl_meta_pop;

  logic          [   RdNumBulk-1:0]      order_ready;
  logic          [   RdNumBulk-1:0]      order_pop;
  logic                                  scan_grant;

  // ===========================================================================
  // AR arbitration
  // ===========================================================================

  rd_issue_t     [   RdNumCtrl-1:0]      ctrl_issue;
  rd_issue_t     [   RdNumBulk-1:0]      bulk_issue;
  logic          [   RdNumCtrl-1:0]      ctrl_take;
  logic          [   RdNumBulk-1:0]      bulk_take;
  logic          [             2:0]      ctrl_pick;
  logic          [             2:0]      bulk_pick;
  logic                                  grant_ctrl;
  logic                                  grant_bulk;
  // The PASID of a grant is used on AR only, inside opw_rd_ar
  /* verilator lint_off UNUSEDSIGNAL */
  rd_issue_t                             grant_req;
  /* verilator lint_on UNUSEDSIGNAL */
  axi_id_t                               free_id;

  for (genvar c = 0; c < 3; c++) begin : g_ctrl_issue
    assign ctrl_issue[c] = '{
            addr: ctrl_req[c].addr,
            beats: ctrl_req[c].beats,
            pasid: ctrl_req[c].pasid,
            job: ctrl_req[c].job,
            tag: ctrl_req[c].tag,
            last: 1'b1
        };
  end

  assign ctrl_issue[RdIdChain] = '{
          addr: chain_addr,
          beats: chain_beats,
          pasid: chain_meta.pasid,
          job: chain_meta.job,
          tag: '0,
          last: chain_last
      };

  assign bulk_issue[RdBulkScan] = '{
          addr: scan_addr,
          beats: scan_beats,
          pasid: scan_pasid,
          job: scan_job,
          tag: '0,
          last: 1'b1
      };

  assign bulk_issue[RdBulkList] = '{
          addr: list_addr,
          beats: list_beats,
          pasid: scan_pasid,
          job: scan_job,
          tag: '0,
          last: 1'b1
      };

  for (genvar k = 0; k < 2; k++) begin : g_refill_issue
    assign bulk_issue[RdBulkRefill0+k] = '{
            addr: refill_addr[k],
            beats: refill_beats[k],
            pasid: refill_meta[k].pasid,
            job: refill_meta[k].job,
            tag: '0,
            last: refill_last[k]
        };
  end

  opw_rd_ar #(
      .NumCtrl   (RdNumCtrl),
      .NumBulk   (RdNumBulk),
      .NumSlots  (RdNumSlots),
      .FetchPool (Cfg.RdFetchPool),
      .CtrlBursts(RdCtrlBursts),
      .ChainBursts(RdChainBursts),
      .BulkLimit (BulkLimit),
      .PortLimit (Cfg.RdOutstanding),
      .issue_t   (rd_issue_t)
  ) u_ar (
      .clk_i            (clk_i),
      .rst_sync_ni      (rst_sync_ni),
      .ctrl_issue_i     (ctrl_issue),
      .ctrl_valid_i     ({chain_valid, ctrl_req_valid}),
      .ctrl_meta_ready_i(ctrl_meta_ready),
      .ctrl_free_i      (ctrl_free),
      .ctrl_out_i       (ctrl_out),
      .bulk_issue_i     (bulk_issue),
      .bulk_valid_i     ({list_valid, refill_valid, scan_valid}),
      .order_ready_i    (bulk_ready),
      .id_free_i        (id_free),
      .bulk_out_i       (bulk_out),
      .lent_i           (scan_lent),
      .scan_lend_i      (scan_lend),
      .ctrl_take_o      (ctrl_take),
      .bulk_take_o      (bulk_take),
      .grant_ctrl_o     (grant_ctrl),
      .grant_bulk_o     (grant_bulk),
      .ctrl_pick_o      (ctrl_pick),
      .bulk_pick_o      (bulk_pick),
      .grant_req_o      (grant_req),
      .free_id_o        (free_id),
      .ar_o             (ar_o),
      .ar_valid_o       (ar_valid_o),
      .ar_ready_i       (ar_ready_i)
  );

  assign ctrl_req_pop = ctrl_take[2:0];
  assign chain_take   = ctrl_take[RdIdChain];
  assign scan_take    = bulk_take[RdBulkScan];
  assign refill_take  = bulk_take[RdBulkRefill0+:2];
  assign list_take    = bulk_take[RdBulkList];

  // ===========================================================================
  // ID pool, burst counts and caps
  // ===========================================================================

  logic          rob_re;
  logic    [2:0] rc_pick;
  logic          rd_burst_end;
  logic          scan_empty;
  logic          keep_beat;
  logic    [3:0] grant_stream;
  axi_id_t       bulk_free_id;
  logic          r_last;
  axi_id_t       r_id;
  logic          chain_end;
  job_id_t       chain_end_job;
  logic          rd_end;
  logic          rd2_end;
  logic          rd2_valid_q;
  rd_read_meta_t rd2_q;
  logic          chain_meta_pop;
  logic    [AxiDataWidth:0] chain_beat;
  logic          chain_beat_last;
  logic          chain_beat_valid;

  opw_rd_track #(
      .Cfg        (Cfg),
      .NumCtrl    (RdNumCtrl),
      .NumBulk    (RdNumBulk),
      .NumSlots   (RdNumSlots),
      .CtrlBursts (RdCtrlBursts),
      .ChainBursts(RdChainBursts),
      .ctrl_meta_t(rd_ctrl_meta_t),
      .issue_t    (rd_issue_t)
  ) u_track (
      .clk_i            (clk_i),
      .rst_sync_ni      (rst_sync_ni),
      .grant_ctrl_i     (grant_ctrl),
      .grant_bulk_i     (grant_bulk),
      .ctrl_pick_i      (ctrl_pick),
      .bulk_pick_i      (bulk_pick),
      .grant_req_i      (grant_req),
      .free_id_i        (free_id),
      .r_last_i         (r_last),
      .r_id_i           (r_id),
      .rob_re_i         (rob_re),
      .rc_pick_i        (rc_pick),
      .rd_burst_end_i   (rd_burst_end),
      .rd_slot_i        (bulk_free_id),
      .order_pop_i      (order_pop),
      .order_ready_i    (order_ready),
      .ctrl_meta_o      (ctrl_meta),
      .ctrl_meta_valid_o(ctrl_meta_valid),
      .ctrl_meta_ready_o(ctrl_meta_ready),
      .ctrl_meta_pop_i  (ctrl_meta_pop | {chain_meta_pop, 3'b000}),
      .ctrl_free_o      (ctrl_free),
      .ctrl_out_o       (ctrl_out),
      .bulk_out_o       (bulk_out),
      .lent_o           (scan_lent),
      .scan_lend_o      (scan_lend),
      .id_free_o        (id_free),
      .bulk_ready_o     (bulk_ready),
      .scan_grant_o     (scan_grant),
      .gather_i         (scan_gather),
      .refill_wait_i    (refill_valid),
      .chain_end_i      (chain_end),
      .chain_end_job_i  (chain_end_job),
      .rd_end_i         (rd_end),
      .rd_end_job_i     (rd2_q.job),
      .job_busy_o       (job_busy_o),
      .striped_i        (scan_striped),
      .flush_i          (scan_flush),
      .plan_beats_i     (plan_beats),
      .plan_keep_i      (plan_keep),
      .scan_stream_i    (scan_stream),
      .grant_stream_o   (grant_stream),
      .keep_beat_o      (keep_beat),
      .plan_take_o      (plan_take)
  );

  // ===========================================================================
  // Reorder buffer read-out
  // ===========================================================================

  logic          [RdNumRsp-1:0][RdRspCountWidth-1:0] rc_count;
  logic          [ RdNumRc-1:0]                      rc_pending_q;

  opw_rd_readout #(
      .NumCtrl      (RdNumCtrl),
      .NumBulk      (RdNumBulk),
      .NumRc        (RdNumRc),
      .NumSlots     (RdNumSlots),
      .RobBeats     (Cfg.RdRobBeats),
      .ScanStreams  (RdScanStreams),
      .ScanDepth    (RdGatherCap),
      .RefillDepth  (Cfg.RdRefillCap),
      .RspDepth     (RdRspDepth),
      .CtrlRspDepth (RdCtrlRspDepth),
      .RspCountWidth(RdRspCountWidth),
      .ctrl_meta_t  (rd_ctrl_meta_t),
      .rd_meta_t    (rd_read_meta_t)
  ) u_readout (
      .clk_i            (clk_i),
      .rst_sync_ni      (rst_sync_ni),
      .grant_i          (grant_bulk),
      .grant_queue_i    (bulk_pick[1:0]),
      .grant_id_i       (free_id),
      .grant_addr_i     (grant_req.addr),
      .grant_beats_i    (grant_req.beats),
      .grant_job_i      (grant_req.job),
      .grant_last_i     (grant_req.last),
      .grant_stream_i   (grant_stream),
      .order_ready_o    (order_ready),
      .r_i              (r_i),
      .r_valid_i        (r_valid_i),
      .r_ready_o        (r_ready_o),
      .r_last_o         (r_last),
      .r_id_o           (r_id),
      .beat_o           (beat_o),
      .chain_beat_o     (chain_beat),
      .chain_beat_last_o(chain_beat_last),
      .chain_beat_valid_o(chain_beat_valid),
      .ctrl_meta_i      (ctrl_meta),
      .ctrl_meta_valid_i(ctrl_meta_valid),
      .ctrl_meta_pop_o  (ctrl_meta_pop),
      .striped_i        (scan_striped),
      .flush_i          (scan_flush),
      .plan_stream_i    (plan_stream),
      .plan_valid_i     (plan_valid),
      .keep_beat_i      (keep_beat),
      .rc_count_i       ({RdRspCountWidth'(0), rc_count}),
      .rob_re_o         (rob_re),
      .rc_pick_o        (rc_pick),
      .rd_slot_o        (bulk_free_id),
      .rd_burst_end_o   (rd_burst_end),
      .order_pop_o      (order_pop),
      .rc_pending_o     (rc_pending_q),
      .scan_empty_o     (scan_empty),
      .rd2_valid_o      (rd2_valid_q),
      .rd2_end_o        (rd2_end),
      .rd2_o            (rd2_q),
      .rdata_o          (rob_rdata)
  );

  // ===========================================================================
  // Chain beats
  // ===========================================================================


  opw_rd_chain #(
      .Depth      (RdChainRspDepth),
      .ctrl_meta_t(rd_ctrl_meta_t)
  ) u_chain (
      .clk_i           (clk_i),
      .rst_sync_ni     (rst_sync_ni),
      .beat_i          (chain_beat),
      .beat_last_i     (chain_beat_last),
      .beat_valid_i    (chain_beat_valid),
      .meta_i          (ctrl_meta[RdIdChain]),
      .meta_valid_i    (ctrl_meta_valid[RdIdChain]),
      .meta_pop_o      (chain_meta_pop),
      .dead_jobs_next_i(dead_jobs),
      .job_kill_next_i (job_kill_next_i),
      .rsp_o           (chain_rsp_o),
      .rsp_valid_o     (chain_rsp_valid_o),
      .rsp_ready_i     (chain_rsp_ready_i),
      .burst_end_o     (chain_end),
      .burst_job_o     (chain_end_job)
  );

  // Job reads end at the delivery stage, dropped or not
  assign rd_end = rd2_end && (rd2_q.client == 3'(IdSched) || rd2_q.client >= 3'(RdNumCtrl));

  // ===========================================================================
  // Delivery, drop and error report
  // ===========================================================================

  rd_bulk_rsp_t                            bulk_rsp;
  logic         [2:0]                      bulk_push;
  logic         [2:0][RdRspCountWidth-1:0] bulk_count;

  opw_rd_deliver #(
      .NumRc        (RdNumRsp),
      .RspDepth     (RdRspDepth),
      .CtrlRspDepth (RdCtrlRspDepth),
      .RspCountWidth(RdRspCountWidth),
      .rd_meta_t    (rd_read_meta_t)
  ) u_deliver (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .rd2_valid_i       (rd2_valid_q),
      .rd2_i             (rd2_q),
      .rdata_i           (rob_rdata),
      .list_push_o       (list_push),
      .count_o           (rc_count),
      .job_kill_next_i   (job_kill_next_i),
      .errored_o         (errored_q),
      .err_o             (err_o),
      .err_valid_o       (err_valid_o),
      .err_ready_i       (err_ready_i),
      .fetch_rsp_o       (fetch_rsp_o),
      .fetch_rsp_valid_o (fetch_rsp_valid_o),
      .fetch_rsp_ready_i (fetch_rsp_ready_i),
      .signal_rsp_o      (signal_rsp_o),
      .signal_rsp_valid_o(signal_rsp_valid_o),
      .signal_rsp_ready_i(signal_rsp_ready_i),
      .sched_rsp_o       (sched_rsp_o),
      .sched_rsp_valid_o (sched_rsp_valid_o),
      .sched_rsp_ready_i (sched_rsp_ready_i),
      .bulk_rsp_o        (bulk_rsp),
      .bulk_push_o       (bulk_push),
      .bulk_count_i      (bulk_count)
  );

  opw_rd_deliver_bulk #(
      .RspDepth     (RdRspDepth),
      .RspCountWidth(RdRspCountWidth)
  ) u_deliver_bulk (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .rsp_i             (bulk_rsp),
      .push_i            (bulk_push),
      .count_o           (bulk_count),
      .job_kill_next_i   (job_kill_next_i),
      .refill_rsp_o      (refill_rsp_o),
      .refill_rsp_valid_o(refill_rsp_valid_o),
      .refill_rsp_ready_i(refill_rsp_ready_i),
      .scan_src_o        (scan_src),
      .scan_src_valid_o  (scan_src_valid),
      .scan_src_ready_i  (scan_src_ready)
  );

  assign scan_drained = scan_empty && (rc_count[RdRcScan] == '0) &&
      !rc_pending_q[RdRcScan] && !rc_pending_q[RdRcList] && !scan_grant;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ctrl_request_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_sync_ni)
      grant_ctrl && ctrl_pick != 3'(RdIdChain) |->
      grant_req.beats != 5'd0 && grant_req.beats <= 5'(RdSlotBeats) &&
      (7'(grant_req.addr[11:6]) + 7'(grant_req.beats)) <= 7'd64);

`endif

endmodule
