// =============================================================================
// opw_wr_port.sv : Write DMA port arbitration and release fence
// =============================================================================

module opw_wr_port
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic                                   clk_i,
    input  logic                                   rst_sync_ni,
    // AXI4 write channels
    output axi_ax_t                                aw_o,
    output logic                                   aw_valid_o,
    input  logic                                   aw_ready_i,
    output axi_w_t                                 w_o,
    output logic                                   w_valid_o,
    input  logic                                   w_ready_i,
    input  axi_b_t                                 b_i,
    input  logic                                   b_valid_i,
    output logic                                   b_ready_o,
    // record streams
    input  addr_t         [   NumStreams-1:0]      stream_addr_i,
    input  logic          [   NumStreams-1:0][4:0] stream_beats_i,
    input  logic          [   NumStreams-1:0]      stream_burst_valid_i,
    output logic          [   NumStreams-1:0]      stream_burst_take_o,
    input  beat_t         [   NumStreams-1:0]      stream_wdata_i,
    input  strb_t         [   NumStreams-1:0]      stream_wstrb_i,
    input  logic          [   NumStreams-1:0]      stream_wvalid_i,
    output logic          [   NumStreams-1:0]      stream_wtake_o,
    output logic          [   NumStreams-1:0]      stream_b_done_o,
    output logic                                   b_error_o,
    input  job_id_t       [   NumStreams-1:0]      stream_job_i,
    input  pasid_t        [   NumStreams-1:0]      stream_pasid_i,
    input  logic          [   NumStreams-1:0]      stream_busy_i,
    input  job_id_t       [   NumStreams-1:0]      stream_load_job_i,
    input  logic          [   NumStreams-1:0]      stream_load_wait_i,
    // control client queues
    input  wr_ctrl_req_t  [WrCtrlClients-1:0]      ctrl_head_i,
    input  logic          [WrCtrlClients-1:0]      ctrl_head_valid_i,
    output logic          [WrCtrlClients-1:0]      ctrl_pop_o,
    input  logic          [WrCtrlClients-1:0]      ctrl_meta_ready_i,
    input  wr_ctrl_meta_t [WrCtrlClients-1:0]      ctrl_meta_i,
    output logic          [WrCtrlClients-1:0]      ctrl_b_pop_o,
    input  logic          [WrCtrlClients-1:0]      ctrl_counted_i,
    input  job_id_t       [WrCtrlClients-1:0]      ctrl_accept_job_i,
    // bursts and beats of the chain writer, the last control client
    input  logic          [              4:0]      chain_beats_i,
    input  logic          [              4:0]      chain_b_beats_i,
    input  beat_t                                  chain_beat_i,
    input  strb_t                                  chain_beat_strb_i,
    input  logic                                   chain_beat_valid_i,
    output logic                                   chain_beat_pop_o,
    // burst client queues
    input  wr_burst_t                              burst_head_i,
    input  logic                                   burst_head_valid_i,
    output logic                                   burst_pop_o,
    input  logic                                   burst_accept_i,
    input  job_id_t                                burst_accept_job_i,
    input  wr_beat_t                               burst_beat_i,
    input  logic                                   burst_beat_valid_i,
    output logic                                   burst_beat_pop_o,
    // completion records (release fence)
    input  cmpl_req_t                              cmpl_req_i,
    input  logic                                   cmpl_req_valid_i,
    output logic                                   cmpl_req_ready_o,
    output cmpl_rsp_t                              cmpl_rsp_o,
    output logic                                   cmpl_rsp_valid_o,
    output addr_t                                  signal_note_o,
    output logic                                   signal_note_valid_o,
    output job_mask_t                              job_busy_o,
    output job_err_t                               err_o,
    output logic                                   err_valid_o,
    input  logic                                   err_ready_i,
    input  job_mask_t                              job_kill_next_i,
    output logic                                   beat_o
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

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // One AXI ID a source: streams 0 to 3, cmdq, sched, chain, completion, burst
  localparam int unsigned NumCtrl = WrCtrlClients;
  localparam int unsigned SrcCtrl0 = NumStreams;
  localparam int unsigned SrcChain = NumStreams + NumCtrl - 1;
  localparam int unsigned SrcCmpl = NumStreams + NumCtrl;
  localparam int unsigned SrcBurst = SrcCmpl + 1;
  localparam int unsigned NumSrc = SrcBurst + 1;
  localparam int unsigned SrcWidth = 4;
  localparam int unsigned CtrlOwed = (NumCtrl - 1) * WrCtrlOwed + WrChainLines;
  localparam int unsigned BurstQueue = 2;
  localparam int unsigned OutWidth = $clog2(Cfg.WrOutstanding + 1);
  localparam int unsigned PendWidth = $clog2(CtrlOwed + Cfg.WrOutstanding + BurstQueue + 2);

  typedef logic [SrcWidth-1:0] src_t;

  if (NumSrc > 2 ** SrcWidth) begin : g_bad_sources
    $error("opw_wr sources exceed the round-robin pick");
  end

  // Open outputs of the library FIFOs are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  typedef struct packed {
    beat_t data;
    strb_t strb;
  } single_t;

  typedef struct packed {
    job_id_t job;
    addr_t   addr;
  } cmpl_meta_t;

  function automatic src_t pick_rr(input logic [NumSrc-1:0] req, input src_t last);
    logic found;
    pick_rr = '0;
    found   = 1'b0;
    for (int i = 0; i < NumSrc; i++) begin
      if (!found && req[i] && (src_t'(i) > last)) begin
        pick_rr = src_t'(i);
        found   = 1'b1;
      end
    end
    for (int i = 0; i < NumSrc; i++) begin
      if (!found && req[i]) begin
        pick_rr = src_t'(i);
        found   = 1'b1;
      end
    end
  endfunction

  // Ready outputs stay low until the first cycle after reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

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

  assign stream_addr         = stream_addr_i;
  assign stream_beats        = stream_beats_i;
  assign stream_burst_valid  = stream_burst_valid_i;
  assign stream_burst_take_o = stream_burst_take;
  assign stream_wdata        = stream_wdata_i;
  assign stream_wstrb        = stream_wstrb_i;
  assign stream_wvalid       = stream_wvalid_i;
  assign stream_wtake_o      = stream_wtake;
  assign stream_b_done_o     = stream_b_done;
  assign b_error_o           = b_error;
  assign stream_job          = stream_job_i;
  assign stream_pasid        = stream_pasid_i;
  assign stream_busy         = stream_busy_i;
  assign stream_load_job     = stream_load_job_i;
  assign stream_load_wait    = stream_load_wait_i;

  // ===========================================================================
  // Control client queues
  // ===========================================================================

  wr_ctrl_req_t  [NumCtrl-1:0] ctrl_head;
  logic          [NumCtrl-1:0] ctrl_head_valid;
  logic          [NumCtrl-1:0] ctrl_pop;
  logic          [NumCtrl-1:0] cm_ready;
  wr_ctrl_meta_t [NumCtrl-1:0] cm_head;
  logic          [NumCtrl-1:0] cm_pop;

  assign ctrl_head       = ctrl_head_i;
  assign ctrl_head_valid = ctrl_head_valid_i;
  assign ctrl_pop_o      = ctrl_pop;
  assign cm_ready        = ctrl_meta_ready_i;
  assign cm_head         = ctrl_meta_i;
  assign ctrl_b_pop_o    = cm_pop;

  // ===========================================================================
  // Completion holding register
  // ===========================================================================

  cmpl_req_t cmpl_q;
  logic      cmpl_valid_q;
  logic      cmpl_ok;
  logic      cmpl_issue;

  assign cmpl_req_ready_o = alive_q && !cmpl_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmpl_valid_q <= 1'b0;
    end else if (cmpl_req_valid_i && cmpl_req_ready_o) begin
      cmpl_valid_q <= 1'b1;
    end else if (cmpl_issue) begin
      cmpl_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmpl_req_valid_i && cmpl_req_ready_o) cmpl_q <= cmpl_req_i;
  end

  // ===========================================================================
  // Burst client queues
  // ===========================================================================

  wr_burst_t burst_head;
  logic      burst_head_valid;
  logic      burst_pop;
  wr_beat_t  burst_w_head;
  logic      burst_w_valid;
  logic      burst_w_pop;

  assign burst_head       = burst_head_i;
  assign burst_head_valid = burst_head_valid_i;
  assign burst_pop_o      = burst_pop;
  assign burst_w_head     = burst_beat_i;
  assign burst_w_valid    = burst_beat_valid_i;
  assign burst_beat_pop_o = burst_w_pop;

  // ===========================================================================
  // Per-job writes awaiting B
  // ===========================================================================

  logic      [MaxJobs-1:0][PendWidth-1:0] job_pending_q;
  job_mask_t                              stream_jobs;
  job_mask_t                              report_open;
  job_mask_t                              fence_busy;

  always_comb begin
    stream_jobs = '0;
    for (int k = 0; k < NumStreams; k++) begin
      if (stream_busy[k]) stream_jobs[stream_job[k]] = 1'b1;
      if (stream_load_wait[k]) stream_jobs[stream_load_job[k]] = 1'b1;
    end
    for (int j = 0; j < MaxJobs; j++) begin
      fence_busy[j] = (job_pending_q[j] != '0) || stream_jobs[j];
      job_busy_o[j] = fence_busy[j] || report_open[j];
    end
  end

  // The record waits until every earlier write of its job has its B response.
  // An open error report needs no term here, because the scheduler builds the
  // record only after the report was taken, and leaving it out keeps the
  // report flags out of the fence.
  assign cmpl_ok = cmpl_valid_q && !fence_busy[cmpl_q.job];

  // ===========================================================================
  // AW arbitration
  // ===========================================================================

  logic    [  NumSrc-1:0] src_ok;
  src_t                   src_pick;
  src_t                   src_last_q;
  logic                   aw_load;
  logic                   grant;
  logic                   space;
  logic    [OutWidth-1:0] out_q;
  logic                   worder_ready;
  logic                   single_ready;
  logic                   cmeta_ready;
  logic                   bmeta_ready;
  axi_ax_t                aw_q;
  logic                   aw_valid_q;
  axi_ax_t                grant_ax;
  single_t                grant_single;
  logic                   grant_is_stream;
  logic                   grant_is_burst;
  logic                   grant_is_single;
  logic                   grant_is_chain;
  logic    [         4:0] grant_beats;

  assign space = (32'(out_q) < Cfg.WrOutstanding) && worder_ready;

  always_comb begin
    for (int k = 0; k < NumStreams; k++) src_ok[k] = stream_burst_valid[k] && space;
    for (int c = 0; c < NumCtrl - 1; c++) begin
      src_ok[SrcCtrl0+c] = ctrl_head_valid[c] && space && single_ready && cm_ready[c];
    end
    src_ok[SrcChain] = ctrl_head_valid[NumCtrl-1] && space && cm_ready[NumCtrl-1];
    src_ok[SrcCmpl]  = cmpl_ok && space && single_ready && cmeta_ready;
    src_ok[SrcBurst] = burst_head_valid && space && bmeta_ready;
  end

  assign src_pick        = pick_rr(src_ok, src_last_q);
  assign aw_load         = !aw_valid_q || aw_ready_i;
  assign grant           = aw_load && (src_ok != '0);
  assign grant_is_stream = (32'(src_pick) < NumStreams);
  assign grant_is_burst  = (src_pick == src_t'(SrcBurst));
  assign grant_is_chain  = (src_pick == src_t'(SrcChain));
  assign grant_is_single = !grant_is_stream && !grant_is_burst && !grant_is_chain;
  assign cmpl_issue      = grant && (src_pick == src_t'(SrcCmpl));
  assign burst_pop       = grant && grant_is_burst;

  always_comb begin
    grant_ax       = '0;
    grant_ax.id    = axi_id_t'(src_pick);
    grant_ax.size  = AxiSize64B;
    grant_ax.burst = AxiBurstIncr;
    grant_single   = '0;
    grant_beats    = 5'd1;
    if (grant_is_stream) begin
      grant_ax.addr = stream_addr[src_pick[1:0]];
      grant_ax.len  = 8'(stream_beats[src_pick[1:0]] - 5'd1);
      grant_ax.user = stream_pasid[src_pick[1:0]];
      grant_beats   = stream_beats[src_pick[1:0]];
    end else if (grant_is_burst) begin
      grant_ax.addr = burst_head.addr;
      grant_ax.len  = 8'(burst_head.beats - 5'd1);
      grant_ax.user = burst_head.pasid;
      grant_beats   = burst_head.beats;
    end else if (src_pick == src_t'(SrcCmpl)) begin
      grant_ax.addr = cmpl_q.addr;
      grant_ax.user = cmpl_q.pasid;
      grant_single  = '{data: beat_t'(cmpl_q.record), strb: '1};
    end else if (grant_is_chain) begin
      grant_ax.addr = ctrl_head[NumCtrl-1].addr;
      grant_ax.len  = 8'(chain_beats_i - 5'd1);
      grant_ax.user = ctrl_head[NumCtrl-1].pasid;
      grant_beats   = chain_beats_i;
    end else begin
      grant_ax.addr = ctrl_head[src_pick-src_t'(SrcCtrl0)].addr;
      grant_ax.user = ctrl_head[src_pick-src_t'(SrcCtrl0)].pasid;
      grant_single = '{
          data: ctrl_head[src_pick-src_t'(SrcCtrl0)].data,
          strb: ctrl_head[src_pick-src_t'(SrcCtrl0)].strb
      };
    end
  end

  always_comb begin
    stream_burst_take = '0;
    ctrl_pop          = '0;
    for (int k = 0; k < NumStreams; k++) begin
      stream_burst_take[k] = grant && (src_pick == src_t'(k));
    end
    for (int c = 0; c < NumCtrl; c++) begin
      ctrl_pop[c] = grant && (src_pick == src_t'(SrcCtrl0 + c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      src_last_q <= src_t'(NumSrc - 1);
    end else begin
      if (aw_load) aw_valid_q <= grant;
      if (grant) src_last_q <= src_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) aw_q <= grant_ax;
  end

  assign aw_o       = aw_q;
  assign aw_valid_o = aw_valid_q;

  // ===========================================================================
  // W ordering
  // ===========================================================================

  opw_wr_port_w #(
      .Cfg     (Cfg),
      .SrcWidth(SrcWidth),
      .single_t(single_t)
  ) u_w (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .grant_i           (grant),
      .grant_source_i    (src_pick),
      .grant_beats_i     (grant_beats),
      .grant_single_i    (grant_is_single),
      .grant_data_i      (grant_single),
      .order_ready_o     (worder_ready),
      .single_ready_o    (single_ready),
      .stream_wdata_i    (stream_wdata),
      .stream_wstrb_i    (stream_wstrb),
      .stream_wvalid_i   (stream_wvalid),
      .stream_wtake_o    (stream_wtake),
      .burst_beat_i      (burst_w_head),
      .burst_beat_valid_i(burst_w_valid),
      .burst_beat_pop_o  (burst_w_pop),
      .chain_beat_i      (chain_beat_i),
      .chain_beat_strb_i (chain_beat_strb_i),
      .chain_beat_valid_i(chain_beat_valid_i),
      .chain_beat_pop_o  (chain_beat_pop_o),
      .w_o               (w_o),
      .w_valid_o         (w_valid_o),
      .w_ready_i         (w_ready_i),
      .beat_o            (beat_o)
  );

  // ===========================================================================
  // B responses
  // ===========================================================================

  logic       b_take;
  src_t       b_source;
  cmpl_meta_t cmeta_head;
  logic       cmeta_pop;
  job_id_t    bmeta_head;
  logic       bmeta_pop;

  assign b_ready_o = alive_q;
  assign b_take    = b_valid_i && b_ready_o;
  assign b_source  = b_i.id[SrcWidth-1:0];
  assign b_error   = b_i.resp[1];
  assign cmeta_pop = b_take && (b_source == src_t'(SrcCmpl));
  assign bmeta_pop = b_take && (b_source == src_t'(SrcBurst));

  always_comb begin
    stream_b_done = '0;
    cm_pop        = '0;
    for (int k = 0; k < NumStreams; k++) stream_b_done[k] = b_take && (b_source == src_t'(k));
    for (int c = 0; c < NumCtrl; c++) cm_pop[c] = b_take && (b_source == src_t'(SrcCtrl0 + c));
  end

  opw_fifo #(
      .T    (cmpl_meta_t),
      .Depth(4)
  ) u_cmpl_meta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  ('{job: cmpl_q.job, addr: cmpl_q.addr}),
      .in_valid_i (cmpl_issue),
      .in_ready_o (cmeta_ready),
      .out_data_o (cmeta_head),
      .out_valid_o(),
      .out_ready_i(cmeta_pop),
      .count_o    ()
  );

  // Job of each burst client write on the port
  opw_fifo #(
      .T    (job_id_t),
      .Depth(Cfg.WrOutstanding)
  ) u_burst_meta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (burst_head.job),
      .in_valid_i (burst_pop),
      .in_ready_o (bmeta_ready),
      .out_data_o (bmeta_head),
      .out_valid_o(),
      .out_ready_i(bmeta_pop),
      .count_o    ()
  );

  // Completion response and signal note, both on the B of the record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmpl_rsp_valid_o    <= 1'b0;
      signal_note_valid_o <= 1'b0;
    end else begin
      cmpl_rsp_valid_o    <= cmeta_pop;
      signal_note_valid_o <= cmeta_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmeta_pop) begin
      cmpl_rsp_o    <= '{job: cmeta_head.job, error: b_error};
      signal_note_o <= cmeta_head.addr;
    end
  end

  // Outstanding bursts and per-job control writes. Control writes are
  // counted a line each, so a chain burst returns all of its lines at once.
  logic [MaxJobs-1:0][4:0] job_dec;

  always_comb begin
    job_dec = '0;
    for (int c = 0; c < NumCtrl - 1; c++) begin
      if (cm_pop[c] && cm_head[c].job_write) job_dec[cm_head[c].job] = 5'd1;
    end
    if (cm_pop[NumCtrl-1] && cm_head[NumCtrl-1].job_write) begin
      job_dec[cm_head[NumCtrl-1].job] = chain_b_beats_i;
    end
    if (bmeta_pop) job_dec[bmeta_head] = 5'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q         <= '0;
      job_pending_q <= '0;
    end else begin
      out_q <= out_q + OutWidth'(grant) - OutWidth'(b_take);
      for (int j = 0; j < MaxJobs; j++) begin
        logic [PendWidth-1:0] add;
        add = '0;
        for (int c = 0; c < NumCtrl; c++) begin
          if (ctrl_counted_i[c] && ctrl_accept_job_i[c] == job_id_t'(j)) begin
            add = add + PendWidth'(1);
          end
        end
        if (burst_accept_i && burst_accept_job_i == job_id_t'(j)) add = add + PendWidth'(1);
        job_pending_q[j] <= job_pending_q[j] + add - PendWidth'(job_dec[j]);
      end
    end
  end

  // ===========================================================================
  // Write addresses and error reports
  // ===========================================================================

  opw_wr_port_err #(
      .Cfg     (Cfg),
      .SrcWidth(SrcWidth)
  ) u_err (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .grant_i          (grant),
      .grant_source_i   (src_pick),
      .grant_beat_addr_i(grant_ax.addr[AxiAddrWidth-1:6]),
      .b_take_i         (b_take),
      .b_source_i       (b_source),
      .b_error_i        (b_error),
      .stream_job_i     (stream_job),
      .burst_job_i      (bmeta_head),
      .ctrl_meta_i      (cm_head),
      .release_i        (cmpl_issue),
      .release_job_i    (cmpl_q.job),
      .err_o            (err_o),
      .err_valid_o      (err_valid_o),
      .err_ready_i      (err_ready_i),
      .report_open_o    (report_open),
      .job_kill_i       (job_kill_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

  outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(out_q) <= Cfg.WrOutstanding);

  b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_take |-> out_q != '0);

  b_known_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_take |-> 32'(b_i.id) < NumSrc);

  chain_burst_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant && grant_is_chain |-> chain_beats_i != '0 && 32'(chain_beats_i) <= MaxBurstBeats);

  cmpl_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmpl_issue |-> job_pending_q[cmpl_q.job] == '0);

`endif

endmodule
