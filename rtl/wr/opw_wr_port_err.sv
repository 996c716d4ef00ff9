// =============================================================================
// opw_wr_port_err.sv : Write addresses and job error reports
// =============================================================================

module opw_wr_port_err
  import opw_pkg::*;
#(
    parameter  opw_cfg_t    Cfg      = OpwDefaultCfg,
    parameter  int unsigned SrcWidth = 4,
    localparam int unsigned NumCtrl  = WrCtrlClients
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // AW grant
    input  logic                             grant_i,
    input  logic          [    SrcWidth-1:0] grant_source_i,
    input  logic          [AxiAddrWidth-7:0] grant_beat_addr_i,
    // B response and the job of its source
    input  logic                             b_take_i,
    input  logic          [    SrcWidth-1:0] b_source_i,
    input  logic                             b_error_i,
    input  job_id_t       [  NumStreams-1:0] stream_job_i,
    input  job_id_t                          burst_job_i,
    input  wr_ctrl_meta_t [     NumCtrl-1:0] ctrl_meta_i,
    // completion record issue of a job
    input  logic                             release_i,
    input  job_id_t                          release_job_i,
    // error reports
    output job_err_t                         err_o,
    output logic                             err_valid_o,
    input  logic                             err_ready_i,
    output job_mask_t                        report_open_o,
    input  job_mask_t                        job_kill_i
);

  localparam int unsigned SrcCtrl0 = NumStreams;
  localparam int unsigned SrcCmpl = NumStreams + NumCtrl;
  localparam int unsigned SrcBurst = SrcCmpl + 1;

  typedef logic [SrcWidth-1:0] src_t;

  // ===========================================================================
  // Write addresses
  // ===========================================================================

  // AxADDR of every write on the port is kept in a RAM, one ring of
  // WrOutstanding entries a source, and read back only for an error report.
  // The completion record never reports, so its ring holds the burst client.
  localparam int unsigned AddrRings = 8;
  localparam int unsigned RingWidth = $clog2(Cfg.WrOutstanding);
  localparam int unsigned BeatAddrWidth = AxiAddrWidth - 6;

  typedef logic [$clog2(AddrRings)-1:0] ring_t;

  function automatic ring_t addr_ring(input src_t source);
    return (source == src_t'(SrcBurst)) ? ring_t'(SrcCmpl) : ring_t'(source);
  endfunction

  logic  [    AddrRings-1:0][RingWidth-1:0] ring_wptr_q;
  logic  [    AddrRings-1:0][RingWidth-1:0] ring_rptr_q;
  logic                                     ring_we;
  logic                                     ring_take;
  ring_t                                    ring_w;
  ring_t                                    ring_r;
  logic  [BeatAddrWidth-1:0]                ring_rdata;

  assign ring_w    = addr_ring(grant_source_i);
  assign ring_r    = addr_ring(b_source_i);
  assign ring_we   = grant_i && (grant_source_i != src_t'(SrcCmpl));
  assign ring_take = b_take_i && (b_source_i != src_t'(SrcCmpl));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_wptr_q <= '0;
      ring_rptr_q <= '0;
    end else begin
      if (ring_we) ring_wptr_q[ring_w] <= ring_wptr_q[ring_w] + RingWidth'(1);
      if (ring_take) ring_rptr_q[ring_r] <= ring_rptr_q[ring_r] + RingWidth'(1);
    end
  end

  opw_ram_1r1w #(
      .Depth(AddrRings * Cfg.WrOutstanding),
      .Width(BeatAddrWidth)
  ) u_addr_ring (
      .clk_i  (clk_i),
      .we_i   (ring_we),
      .waddr_i({ring_w, ring_wptr_q[ring_w]}),
      .wdata_i(grant_beat_addr_i),
      .re_i   (ring_take && b_error_i),
      .raddr_i({ring_r, ring_rptr_q[ring_r]}),
      .rdata_o(ring_rdata)
  );

  // ===========================================================================
  // Error report, one a job until the job is killed or its record is issued
  // ===========================================================================

  job_mask_t reported_q;
  job_mask_t kill_q;
  job_mask_t open_q;
  job_mask_t released;
  job_mask_t taken;
  logic      b_report;
  job_id_t   b_job;
  logic      report_q;
  job_id_t   report_job_q;

  always_comb begin
    b_report = 1'b0;
    b_job    = '0;
    if (b_take_i && b_error_i) begin
      if (32'(b_source_i) < NumStreams) begin
        b_report = 1'b1;
        b_job    = stream_job_i[b_source_i[1:0]];
      end else if (b_source_i == src_t'(SrcBurst)) begin
        b_report = 1'b1;
        b_job    = burst_job_i;
      end else if (b_source_i != src_t'(SrcCmpl)) begin
        b_report = ctrl_meta_i[b_source_i-src_t'(SrcCtrl0)].job_write;
        b_job    = ctrl_meta_i[b_source_i-src_t'(SrcCtrl0)].job;
      end
    end
  end

  // The record is the last write of a job, so its issue ends the job's mark
  // even when the error never killed the job
  assign released = release_i ? job_mask_t'(1) << release_job_i : '0;
  assign taken    = (err_valid_o && err_ready_i) ? job_mask_t'(1) << err_o.job : '0;

  // The address comes from the ring a cycle after the B, so the report follows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= '0;
      kill_q     <= '0;
      open_q     <= '0;
      report_q   <= 1'b0;
    end else begin
      kill_q     <= job_kill_i;
      reported_q <= reported_q & ~(kill_q & ~job_kill_i) & ~released;
      open_q     <= open_q & ~taken;
      report_q   <= b_report && !reported_q[b_job];
      if (b_report && !reported_q[b_job]) begin
        reported_q[b_job] <= 1'b1;
        open_q[b_job]     <= 1'b1;
      end
    end
  end

  // A report on its way keeps the job busy, so that its completion record
  // is built only after the scheduler has taken the error
  assign report_open_o = open_q;

  always_ff @(posedge clk_i) begin
    if (b_report) report_job_q <= b_job;
  end

  opw_err_pick u_err (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .report_i   (report_q),
      .job_i      (report_job_q),
      .beat_addr_i(ring_rdata),
      .err_o      (err_o),
      .err_valid_o(err_valid_o),
      .err_ready_i(err_ready_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  no_release_with_report_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> !open_q[release_job_i]);

  report_taken_when_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_o && err_ready_i |-> open_q[err_o.job]);
`endif

endmodule
