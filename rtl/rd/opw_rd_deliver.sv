// =============================================================================
// opw_rd_deliver.sv : Read DMA drop rule, errors and control queues
// =============================================================================

module opw_rd_deliver
  import opw_pkg::*;
#(
    parameter int unsigned NumRc         = opw_rd_pkg::RdNumRsp,
    parameter int unsigned RspDepth      = opw_rd_pkg::RdRspDepth,
    parameter int unsigned CtrlRspDepth  = opw_rd_pkg::RdCtrlRspDepth,
    parameter int unsigned RspCountWidth = opw_rd_pkg::RdRspCountWidth,
    parameter type         rd_meta_t     = opw_rd_pkg::rd_read_meta_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_sync_ni,
    // read data and its client
    input  logic                                             rd2_valid_i,
    input  rd_meta_t                                         rd2_i,
    input  logic         [AxiDataWidth:0]                    rdata_i,
    output logic                                             list_push_o,
    output logic         [     NumRc-1:0][RspCountWidth-1:0] count_o,
    // errors and kill
    input  job_mask_t                                        job_kill_next_i,
    output job_mask_t                                        errored_o,
    output job_err_t                                         err_o,
    output logic                                             err_valid_o,
    input  logic                                             err_ready_i,
    output rd_ctrl_rsp_t                                     fetch_rsp_o,
    output logic                                             fetch_rsp_valid_o,
    input  logic                                             fetch_rsp_ready_i,
    output rd_ctrl_rsp_t                                     signal_rsp_o,
    output logic                                             signal_rsp_valid_o,
    input  logic                                             signal_rsp_ready_i,
    output rd_ctrl_rsp_t                                     sched_rsp_o,
    output logic                                             sched_rsp_valid_o,
    input  logic                                             sched_rsp_ready_i,
    // bulk and scan queues of opw_rd_deliver_bulk
    output rd_bulk_rsp_t                                     bulk_rsp_o,
    output logic         [           2:0]                    bulk_push_o,
    input  logic         [           2:0][RspCountWidth-1:0] bulk_count_i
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

  localparam int unsigned IdFetch = 0;
  localparam int unsigned IdSignal = 1;
  localparam int unsigned IdSched = 2;
  localparam int unsigned RcChain = 3;
  localparam int unsigned RcScan = 6;
  localparam int unsigned RcList = 7;

  function automatic int unsigned rsp_depth(input int unsigned client);
    return (client < 3) ? CtrlRspDepth : RspDepth;
  endfunction

  // Pushes are credited by the caller, so the FIFO readies are not needed
  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // Drop and error report
  // ===========================================================================

  job_mask_t                errored_q;
  job_mask_t                kill_q;
  logic                     rd2_bulk;
  logic                     rd2_error;
  logic                     rd2_drop;
  logic                     rd2_keep;
  logic                     rd2_report;
  rd_ctrl_rsp_t             ctrl_rsp;
  rd_bulk_rsp_t             bulk_rsp;
  logic         [NumRc-1:0] push;
  logic         [  NumRc:0] rc_push;

  assign rd2_bulk = (rd2_i.client >= 3'(RcChain));
  assign rd2_error = rdata_i[AxiDataWidth];
  assign rd2_drop = rd2_bulk && (errored_q[rd2_i.job] || job_kill_i[rd2_i.job]);
  assign rd2_keep = rd2_valid_i && !rd2_drop;
  assign rd2_report = rd2_keep && rd2_bulk && rd2_error;

  assign ctrl_rsp = '{
          data: rdata_i[AxiDataWidth-1:0],
          tag: rd2_i.tag,
          last: rd2_i.last,
          error: rd2_error
      };

  assign bulk_rsp = '{
          data: rdata_i[AxiDataWidth-1:0],
          job: rd2_i.job,
          last: rd2_i.last,
          error: rd2_error
      };

  always_comb begin
    rc_push = '0;
    rc_push[rd2_i.client] = rd2_keep;
  end

  assign push        = rc_push[NumRc-1:0];
  assign list_push_o = rc_push[RcList];

  // Errors are reported once a job, and the bit clears when the job kill ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errored_q <= '0;
      kill_q    <= '0;
    end else begin
      kill_q    <= job_kill_i;
      errored_q <= errored_q & ~(kill_q & ~job_kill_i);
      if (rd2_report) errored_q[rd2_i.job] <= 1'b1;
    end
  end

  assign errored_o = errored_q;

  opw_err_pick u_err (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .report_i   (rd2_report),
      .job_i      (rd2_i.job),
      .beat_addr_i(rd2_i.beat_addr),
      .err_o      (err_o),
      .err_valid_o(err_valid_o),
      .err_ready_i(err_ready_i)
  );

  // ===========================================================================
  // Control responses
  // ===========================================================================

  // Control responses are single beats or short descriptors, so two entries
  // each are enough
  localparam int unsigned CtrlCountWidth = $clog2(CtrlRspDepth + 1);

  logic [2:0][CtrlCountWidth-1:0] ctrl_rsp_count;

  opw_fifo #(
      .T    (rd_ctrl_rsp_t),
      .Depth(CtrlRspDepth)
  ) u_fetch_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (ctrl_rsp),
      .in_valid_i (push[IdFetch]),
      .in_ready_o (),
      .out_data_o (fetch_rsp_o),
      .out_valid_o(fetch_rsp_valid_o),
      .out_ready_i(fetch_rsp_ready_i),
      .count_o    (ctrl_rsp_count[IdFetch])
  );

  opw_fifo #(
      .T    (rd_ctrl_rsp_t),
      .Depth(CtrlRspDepth)
  ) u_signal_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (ctrl_rsp),
      .in_valid_i (push[IdSignal]),
      .in_ready_o (),
      .out_data_o (signal_rsp_o),
      .out_valid_o(signal_rsp_valid_o),
      .out_ready_i(signal_rsp_ready_i),
      .count_o    (ctrl_rsp_count[IdSignal])
  );

  opw_fifo #(
      .T    (rd_ctrl_rsp_t),
      .Depth(CtrlRspDepth)
  ) u_sched_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (ctrl_rsp),
      .in_valid_i (push[IdSched]),
      .in_ready_o (),
      .out_data_o (sched_rsp_o),
      .out_valid_o(sched_rsp_valid_o),
      .out_ready_i(sched_rsp_ready_i),
      .count_o    (ctrl_rsp_count[IdSched])
  );

  for (genvar c = 0; c < 3; c++) begin : g_ctrl_count
    assign count_o[c] = RspCountWidth'(ctrl_rsp_count[c]);
  end

  // ===========================================================================
  // Bulk responses
  // ===========================================================================

  assign bulk_rsp_o = bulk_rsp;
  // Chain beats never reach the buffer read-out
  assign bulk_push_o = push[RcScan:RcChain+1];
  assign count_o[RcScan:RcChain+1] = bulk_count_i;
  assign count_o[RcChain] = '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  delivery_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd2_keep && rd2_i.client != 3'(RcList) |-> 32'(count_o[rd2_i.client]) < rsp_depth(
      32'(rd2_i.client)
  ));
`endif

endmodule
