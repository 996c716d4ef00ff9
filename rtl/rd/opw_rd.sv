// =============================================================================
// opw_rd.sv : Read DMA with per-client reorder buffer
// =============================================================================

module opw_rd
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic               clk_i,
    input  logic               rst_ni,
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
    input  job_mask_t          job_kill_i,
    output logic               beat_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned SlotBeats = MaxBurstBeats;
  localparam int unsigned NumSlots = Cfg.RdRobBeats / SlotBeats;
  localparam int unsigned BeatAddrWidth = AxiAddrWidth - 6;

  // Control IDs own a slot each, used as a ring. Bulk IDs map one to one on
  // the remaining slots, so a bulk ID is reused only once its slot is empty.
  localparam int unsigned IdFetch = 0;
  localparam int unsigned IdChain = 3;
  localparam int unsigned NumCtrl = 4;
  localparam int unsigned CtrlBursts = 4;

  localparam int unsigned BulkLimit = Cfg.RdOutstanding - Cfg.RdFetchPool - 3 * CtrlBursts;
  localparam int unsigned BulkCountWidth = $clog2(Cfg.RdOutstanding + 1);

  // Bulk issue sources
  localparam int unsigned BulkScan = 0;
  localparam int unsigned ScanStreams = MaxColumns + 1;
  localparam int unsigned ScanHeldWidth = $clog2(Cfg.RdScanCap + 1);
  localparam int unsigned BulkRefill0 = 1;
  localparam int unsigned BulkList = 3;
  localparam int unsigned NumBulk = 4;

  // Read-out clients of the reorder buffer
  localparam int unsigned RcChain = 3;
  localparam int unsigned RcScan = 6;
  localparam int unsigned RcList = 7;
  localparam int unsigned NumRsp = 7;
  localparam int unsigned NumRc = 8;
  localparam int unsigned RspDepth = 3;
  localparam int unsigned CtrlRspDepth = 2;
  localparam int unsigned RspCountWidth = $clog2(RspDepth + 1);

  if (NumSlots != (1 << AxiIdWidth)) begin : g_bad_rob
    $error("opw_rd needs one 16-beat reorder slot per read ID");
  end
  if (Cfg.RdFetchPool > SlotBeats || Cfg.RdFetchPool == 0) begin : g_bad_pool
    $error("opw_rd packet fetch pool must fit one slot");
  end
  if (BulkLimit < 1 || Cfg.RdScanCap + 2 * Cfg.RdRefillCap > NumSlots - NumCtrl) begin : g_bad_caps
    $error("opw_rd bulk caps exceed the bulk IDs");
  end

  // Open outputs of the library blocks are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  typedef struct packed {
    pasid_t  pasid;
    job_id_t job;
  } bulk_meta_t;

  typedef struct packed {
    logic [BeatAddrWidth-1:0] beat_addr;
    logic [4:0]               beats;
    logic [QueueIdWidth-1:0]  tag;
    job_id_t                  job;
    logic                     last;
  } ctrl_meta_t;

  typedef struct packed {
    addr_t                   addr;
    logic [4:0]              beats;
    pasid_t                  pasid;
    job_id_t                 job;
    logic [QueueIdWidth-1:0] tag;
    logic                    last;
  } issue_t;

  function automatic int unsigned rsp_depth(input int unsigned client);
    return (client < 3) ? CtrlRspDepth : RspDepth;
  endfunction

  // ===========================================================================
  // Client requests and burst splitters
  // ===========================================================================

  rd_ctrl_req_t [2:0] ctrl_req;
  logic         [2:0] ctrl_req_valid;
  logic         [2:0] ctrl_req_pop;

  job_mask_t          errored_q;
  job_mask_t          dead_jobs;

  assign dead_jobs = errored_q | job_kill_i;

  addr_t                 chain_addr;
  logic       [4:0]      chain_beats;
  logic                  chain_last;
  bulk_meta_t            chain_meta;
  logic                  chain_valid;
  logic                  chain_take;

  addr_t      [1:0]      refill_addr;
  logic       [1:0][4:0] refill_beats;
  logic       [1:0]      refill_last;
  bulk_meta_t [1:0]      refill_meta;
  logic       [1:0]      refill_valid;
  logic       [1:0]      refill_take;

  opw_rd_client #(
      .meta_t(bulk_meta_t)
  ) u_client (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dead_jobs_i       (dead_jobs),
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
  logic    [           3:0] plan_stream;
  logic    [          16:0] plan_beats;
  logic                     plan_keep;
  logic                     plan_valid;
  logic                     plan_take;

  opw_rd_scan u_scan (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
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
      .job_kill_i       (job_kill_i),
      .job_error_i      (errored_q)
  );

  // ===========================================================================
  // Issue state
  // ===========================================================================

  logic       [       NumCtrl-1:0][4:0] ctrl_free_q;  // ring beats not yet reserved
  logic       [       NumCtrl-1:0][4:0] ctrl_out_q;  // bursts on the port
  logic       [BulkCountWidth-1:0]      bulk_out_q;
  logic       [      NumSlots-1:0]      id_free_q;

  logic       [       NumCtrl-1:0]      ctrl_meta_push;
  ctrl_meta_t [       NumCtrl-1:0]      ctrl_meta;
  logic       [       NumCtrl-1:0]      ctrl_meta_valid;
  logic       [       NumCtrl-1:0]      ctrl_meta_ready;
  logic       [       NumCtrl-1:0]      ctrl_meta_pop;

  logic       [       NumBulk-1:0]      order_ready;
  logic       [       NumBulk-1:0]      order_pop;
  logic                                 scan_ready;
  logic                                 list_ready;
  logic                                 scan_grant;
  logic                                 scan_release;

  // ===========================================================================
  // AR arbitration
  // ===========================================================================

  issue_t     [       NumCtrl-1:0]      ctrl_issue;
  issue_t     [       NumBulk-1:0]      bulk_issue;
  logic       [       NumCtrl-1:0]      ctrl_take;
  logic       [       NumBulk-1:0]      bulk_take;
  logic       [               2:0]      ctrl_pick;
  logic       [               2:0]      bulk_pick;
  logic                                 grant_ctrl;
  logic                                 grant_bulk;
  // The PASID of a grant is used on AR only, inside opw_rd_ar
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t                               grant_req;
  /* verilator lint_on UNUSEDSIGNAL */
  axi_id_t                              free_id;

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

  assign ctrl_issue[IdChain] = '{
          addr: chain_addr,
          beats: chain_beats,
          pasid: chain_meta.pasid,
          job: chain_meta.job,
          tag: '0,
          last: chain_last
      };

  assign bulk_issue[BulkScan] = '{
          addr: scan_addr,
          beats: scan_beats,
          pasid: scan_pasid,
          job: scan_job,
          tag: '0,
          last: 1'b1
      };

  assign bulk_issue[BulkList] = '{
          addr: list_addr,
          beats: list_beats,
          pasid: scan_pasid,
          job: scan_job,
          tag: '0,
          last: 1'b1
      };

  for (genvar k = 0; k < 2; k++) begin : g_refill_issue
    assign bulk_issue[BulkRefill0+k] = '{
            addr: refill_addr[k],
            beats: refill_beats[k],
            pasid: refill_meta[k].pasid,
            job: refill_meta[k].job,
            tag: '0,
            last: refill_last[k]
        };
  end

  opw_rd_ar #(
      .NumCtrl   (NumCtrl),
      .NumBulk   (NumBulk),
      .NumSlots  (NumSlots),
      .FetchPool (Cfg.RdFetchPool),
      .CtrlBursts(CtrlBursts),
      .BulkLimit (BulkLimit),
      .BulkCountWidth(BulkCountWidth),
      .issue_t   (issue_t)
  ) u_ar (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctrl_issue_i     (ctrl_issue),
      .ctrl_valid_i     ({chain_valid, ctrl_req_valid}),
      .ctrl_meta_ready_i(ctrl_meta_ready),
      .ctrl_free_i      (ctrl_free_q),
      .ctrl_out_i       (ctrl_out_q),
      .bulk_issue_i     (bulk_issue),
      .bulk_valid_i     ({list_valid, refill_valid, scan_valid}),
      .order_ready_i    ({list_ready, order_ready[BulkRefill0+1:BulkRefill0], scan_ready}),
      .id_free_i        (id_free_q),
      .bulk_out_i       (bulk_out_q),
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
  assign chain_take   = ctrl_take[IdChain];
  assign scan_take    = bulk_take[BulkScan];
  assign refill_take  = bulk_take[BulkRefill0+:2];
  assign list_take    = bulk_take[BulkList];

  // ===========================================================================
  // Per-ID bookkeeping
  // ===========================================================================

  // Only the chain reader reports an address, and only packet fetches keep
  // more than CtrlBursts bursts in their slot
  typedef struct packed {
    logic [4:0]              beats;
    logic [QueueIdWidth-1:0] tag;
    job_id_t                 job;
    logic                    last;
  } ctrl_short_t;

  ctrl_short_t ctrl_short;

  assign ctrl_short = '{
          beats: grant_req.beats,
          tag: grant_req.tag,
          job: grant_req.job,
          last: grant_req.last
      };

  for (genvar c = 0; c < NumCtrl; c++) begin : g_ctrl_meta
    assign ctrl_meta_push[c] = grant_ctrl && (ctrl_pick == 3'(c));

    if (c == IdChain) begin : g_chain
      opw_fifo #(
          .T    (ctrl_meta_t),
          .Depth(CtrlBursts)
      ) u_meta (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_data_i  ({grant_req.addr[AxiAddrWidth-1:6], ctrl_short}),
          .in_valid_i (ctrl_meta_push[c]),
          .in_ready_o (ctrl_meta_ready[c]),
          .out_data_o (ctrl_meta[c]),
          .out_valid_o(ctrl_meta_valid[c]),
          .out_ready_i(ctrl_meta_pop[c]),
          .count_o    ()
      );
    end else begin : g_short
      ctrl_short_t head;

      opw_fifo #(
          .T    (ctrl_short_t),
          .Depth((c == IdFetch) ? Cfg.RdFetchPool : CtrlBursts)
      ) u_meta (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_data_i  (ctrl_short),
          .in_valid_i (ctrl_meta_push[c]),
          .in_ready_o (ctrl_meta_ready[c]),
          .out_data_o (head),
          .out_valid_o(ctrl_meta_valid[c]),
          .out_ready_i(ctrl_meta_pop[c]),
          .count_o    ()
      );

      assign ctrl_meta[c] = {BeatAddrWidth'(0), head};
    end
  end

  // The scan is capped on the IDs it holds, queued or being read
  logic                     rob_re;
  logic [              2:0] rc_pick;
  logic                     rd_burst_end;
  logic                     scan_empty;
  logic [ScanHeldWidth-1:0] scan_held_q;
  logic [             16:0] plan_index_q;
  logic                     plan_last;
  logic                     keep_beat;
  logic                     scan_read;
  logic [              3:0] grant_stream;

  assign grant_stream = (bulk_pick == 3'(BulkScan)) ? scan_stream : 4'd0;
  // The row-ID list reads of a gather share the scan cap
  assign scan_ready = (32'(scan_held_q) < Cfg.RdScanCap) && order_ready[BulkScan];
  assign list_ready = (32'(scan_held_q) < Cfg.RdScanCap) && order_ready[BulkList];
  assign scan_grant = grant_bulk && (bulk_pick == 3'(BulkScan) || bulk_pick == 3'(BulkList));
  assign scan_release = order_pop[BulkScan] || order_pop[BulkList];

  // The last beat of a plan step that the next tile also uses stays in its slot
  assign plan_last = (plan_index_q == plan_beats - 17'd1);
  assign keep_beat = scan_striped && !scan_flush && plan_last && plan_keep;
  assign scan_read = rob_re && (rc_pick == 3'(RcScan));
  assign plan_take = scan_read && scan_striped && !scan_flush && plan_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_held_q  <= '0;
      plan_index_q <= '0;
    end else begin
      scan_held_q <= scan_held_q + ScanHeldWidth'(scan_grant) - ScanHeldWidth'(scan_release);
      if (scan_flush) plan_index_q <= '0;
      else if (plan_take) plan_index_q <= '0;
      else if (scan_read && scan_striped) plan_index_q <= plan_index_q + 17'd1;
    end
  end

  // ===========================================================================
  // R capture
  // ===========================================================================

  logic   r_ready_q;
  logic   r_valid_q;
  axi_r_t r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      r_valid_q <= r_valid_i && r_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && r_ready_q) r_q <= r_i;
  end

  assign r_ready_o = r_ready_q;
  assign beat_o    = r_valid_i && r_ready_q;

  // ===========================================================================
  // Reorder buffer read-out
  // ===========================================================================

  logic [NumRsp-1:0][RspCountWidth-1:0] rc_count;
  logic [NumRc-1:0] rc_pending_q;

  typedef struct packed {
    logic [2:0]               client;
    logic [QueueIdWidth-1:0]  tag;
    job_id_t                  job;
    logic                     last;
    logic [BeatAddrWidth-1:0] beat_addr;
  } rd_meta_t;

  logic     rd2_valid_q;
  rd_meta_t rd2_q;
  axi_id_t  bulk_free_id;

  opw_rd_readout #(
      .NumCtrl      (NumCtrl),
      .NumBulk      (NumBulk),
      .NumRc        (NumRc),
      .NumSlots     (NumSlots),
      .RobBeats     (Cfg.RdRobBeats),
      .ScanStreams  (ScanStreams),
      .ScanDepth    (Cfg.RdScanCap),
      .RefillDepth  (Cfg.RdRefillCap),
      .RspDepth     (RspDepth),
      .CtrlRspDepth (CtrlRspDepth),
      .RspCountWidth(RspCountWidth),
      .ctrl_meta_t  (ctrl_meta_t),
      .rd_meta_t    (rd_meta_t)
  ) u_readout (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .grant_i          (grant_bulk),
      .grant_queue_i    (bulk_pick[1:0]),
      .grant_id_i       (free_id),
      .grant_addr_i     (grant_req.addr),
      .grant_beats_i    (grant_req.beats),
      .grant_job_i      (grant_req.job),
      .grant_last_i     (grant_req.last),
      .grant_stream_i   (grant_stream),
      .order_ready_o    (order_ready),
      .we_i             (r_valid_q),
      .wid_i            (r_q.id),
      .wdata_i          ({r_q.resp[1], r_q.data}),
      .ctrl_meta_i      (ctrl_meta),
      .ctrl_meta_valid_i(ctrl_meta_valid),
      .ctrl_meta_pop_o  (ctrl_meta_pop),
      .striped_i        (scan_striped),
      .flush_i          (scan_flush),
      .plan_stream_i    (plan_stream),
      .plan_valid_i     (plan_valid),
      .keep_beat_i      (keep_beat),
      .rc_count_i       ({RspCountWidth'(0), rc_count}),
      .rob_re_o         (rob_re),
      .rc_pick_o        (rc_pick),
      .rd_slot_o        (bulk_free_id),
      .rd_burst_end_o   (rd_burst_end),
      .order_pop_o      (order_pop),
      .rc_pending_o     (rc_pending_q),
      .scan_empty_o     (scan_empty),
      .rd2_valid_o      (rd2_valid_q),
      .rd2_o            (rd2_q),
      .rdata_o          (rob_rdata)
  );

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [NumCtrl-1:0] ctrl_issue_now;
  logic [NumCtrl-1:0] ctrl_read_now;
  logic [NumCtrl-1:0] ctrl_done_now;
  logic               bulk_done_now;

  always_comb begin
    for (int c = 0; c < NumCtrl; c++) begin
      ctrl_issue_now[c] = ctrl_meta_push[c];
      ctrl_read_now[c]  = rob_re && (rc_pick == 3'(c));
      ctrl_done_now[c]  = r_valid_q && r_q.last && (r_q.id == axi_id_t'(c));
    end
    bulk_done_now = r_valid_q && r_q.last && (32'(r_q.id) >= NumCtrl);
  end

  for (genvar c = 0; c < NumCtrl; c++) begin : g_ctrl_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_free_q[c] <= 5'(SlotBeats);
        ctrl_out_q[c]  <= '0;
      end else begin
        ctrl_free_q[c] <= ctrl_free_q[c] - (ctrl_issue_now[c] ? grant_req.beats : 5'd0) +
            5'(ctrl_read_now[c]);
        ctrl_out_q[c] <= ctrl_out_q[c] + 5'(ctrl_issue_now[c]) - 5'(ctrl_done_now[c]);
      end
    end
  end

  // A bulk ID returns to the pool after the last beat of its burst is read
  logic bulk_free_now;


  assign bulk_free_now = rob_re && rd_burst_end && (rc_pick >= 3'(NumCtrl));


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bulk_out_q <= '0;
      id_free_q  <= '0;
      for (int i = NumCtrl; i < NumSlots; i++) id_free_q[i] <= 1'b1;
    end else begin
      bulk_out_q <= bulk_out_q + BulkCountWidth'(grant_bulk) - BulkCountWidth'(bulk_done_now);
      if (bulk_free_now) id_free_q[bulk_free_id] <= 1'b1;
      if (grant_bulk) id_free_q[free_id] <= 1'b0;
    end
  end


  // ===========================================================================
  // Delivery, drop and error report
  // ===========================================================================

  logic                     rd2_bulk;
  logic                     rd2_error;
  logic                     rd2_drop;
  logic                     rd2_keep;
  rd_ctrl_rsp_t             ctrl_rsp;
  rd_bulk_rsp_t             bulk_rsp;
  logic         [NumRc-1:0] rc_push;

  assign rd2_bulk = (rd2_q.client >= 3'(RcChain));
  assign rd2_error = rob_rdata[AxiDataWidth];
  assign rd2_drop = rd2_bulk && dead_jobs[rd2_q.job];
  assign rd2_keep = rd2_valid_q && !rd2_drop;

  assign ctrl_rsp = '{
          data: rob_rdata[AxiDataWidth-1:0],
          tag: rd2_q.tag,
          last: rd2_q.last,
          error: rd2_error
      };

  assign bulk_rsp = '{
          data: rob_rdata[AxiDataWidth-1:0],
          job: rd2_q.job,
          last: rd2_q.last,
          error: rd2_error
      };

  always_comb begin
    rc_push = '0;
    rc_push[rd2_q.client] = rd2_keep;
  end

  assign list_push = rc_push[RcList];

  opw_rd_deliver #(
      .NumRc        (NumRsp),
      .RspDepth     (RspDepth),
      .CtrlRspDepth (CtrlRspDepth),
      .RspCountWidth(RspCountWidth)
  ) u_deliver (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_i            (rc_push[NumRsp-1:0]),
      .ctrl_rsp_i        (ctrl_rsp),
      .bulk_rsp_i        (bulk_rsp),
      .count_o           (rc_count),
      .job_kill_i        (job_kill_i),
      .fetch_rsp_o       (fetch_rsp_o),
      .fetch_rsp_valid_o (fetch_rsp_valid_o),
      .fetch_rsp_ready_i (fetch_rsp_ready_i),
      .signal_rsp_o      (signal_rsp_o),
      .signal_rsp_valid_o(signal_rsp_valid_o),
      .signal_rsp_ready_i(signal_rsp_ready_i),
      .sched_rsp_o       (sched_rsp_o),
      .sched_rsp_valid_o (sched_rsp_valid_o),
      .sched_rsp_ready_i (sched_rsp_ready_i),
      .chain_rsp_o       (chain_rsp_o),
      .chain_rsp_valid_o (chain_rsp_valid_o),
      .chain_rsp_ready_i (chain_rsp_ready_i),
      .refill_rsp_o      (refill_rsp_o),
      .refill_rsp_valid_o(refill_rsp_valid_o),
      .refill_rsp_ready_i(refill_rsp_ready_i),
      .scan_src_o        (scan_src),
      .scan_src_valid_o  (scan_src_valid),
      .scan_src_ready_i  (scan_src_ready)
  );

  assign scan_drained = scan_empty && (rc_count[RcScan] == '0) &&
      !rc_pending_q[RcScan] && !rc_pending_q[RcList] && !scan_grant;

  // Errors are reported once a job, and the bit clears when the job kill ends
  job_mask_t                     err_pending_q;
  job_mask_t                     kill_q;
  logic      [BeatAddrWidth-1:0] err_addr_q    [MaxJobs];
  logic                          err_valid_q;
  job_err_t                      err_q;
  logic                          rd2_report;
  job_id_t                       err_pick;
  logic                          err_load;

  assign rd2_report = rd2_keep && rd2_bulk && rd2_error;
  assign err_load   = !err_valid_q || err_ready_i;

  always_comb begin
    err_pick = '0;
    for (int j = MaxJobs - 1; j >= 0; j--) begin
      if (err_pending_q[j]) err_pick = job_id_t'(j);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errored_q     <= '0;
      err_pending_q <= '0;
      kill_q        <= '0;
      err_valid_q   <= 1'b0;
    end else begin
      kill_q    <= job_kill_i;
      errored_q <= errored_q & ~(kill_q & ~job_kill_i);
      if (rd2_report) begin
        errored_q[rd2_q.job]     <= 1'b1;
        err_pending_q[rd2_q.job] <= 1'b1;
      end
      if (err_load) begin
        err_valid_q <= (err_pending_q != '0);
        if (err_pending_q != '0) err_pending_q[err_pick] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd2_report) begin
      err_addr_q[rd2_q.job] <= rd2_q.beat_addr;
    end
    if (err_load && (err_pending_q != '0)) begin
      err_q <= '{job: err_pick, code: StatusMemoryError, addr: {err_addr_q[err_pick], 6'd0}};
    end
  end

  assign err_o       = err_q;
  assign err_valid_o = err_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  err_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_o && !err_ready_i |=> err_valid_o && $stable(
      err_o
  ));

  r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_q |-> (32'(r_q.id) < NumCtrl) ? ctrl_out_q[r_q.id[1:0]] != '0 : !id_free_q[r_q.id]);

  bulk_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(bulk_out_q) <= BulkLimit);

  ctrl_ring_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_free_q[0] <= 5'(SlotBeats) && ctrl_free_q[1] <= 5'(SlotBeats) &&
      ctrl_free_q[2] <= 5'(SlotBeats) && ctrl_free_q[3] <= 5'(SlotBeats));

  ctrl_request_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_ctrl && ctrl_pick != 3'(IdChain) |->
      grant_req.beats != 5'd0 && grant_req.beats <= 5'(SlotBeats) &&
      (7'(grant_req.addr[11:6]) + 7'(grant_req.beats)) <= 7'd64);

  scan_within_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(scan_held_q) <= Cfg.RdScanCap);

  delivery_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd2_keep && rd2_q.client != 3'(RcList) |-> 32'(rc_count[rd2_q.client]) < rsp_depth(
      32'(rd2_q.client)
  ));
`endif

endmodule
