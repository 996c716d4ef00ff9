// =============================================================================
// opw_rd_deliver.sv : Read DMA response queues, one a client
// =============================================================================

module opw_rd_deliver
  import opw_pkg::*;
#(
    parameter int unsigned NumRc         = 7,
    parameter int unsigned RspDepth      = 3,
    parameter int unsigned CtrlRspDepth  = 2,
    parameter int unsigned RspCountWidth = 2
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic         [NumRc-1:0]                    push_i,
    input  rd_ctrl_rsp_t                                ctrl_rsp_i,
    input  rd_bulk_rsp_t                                bulk_rsp_i,
    output logic         [NumRc-1:0][RspCountWidth-1:0] count_o,
    input  job_mask_t                                   job_kill_i,
    output rd_ctrl_rsp_t                                fetch_rsp_o,
    output logic                                        fetch_rsp_valid_o,
    input  logic                                        fetch_rsp_ready_i,
    output rd_ctrl_rsp_t                                signal_rsp_o,
    output logic                                        signal_rsp_valid_o,
    input  logic                                        signal_rsp_ready_i,
    output rd_ctrl_rsp_t                                sched_rsp_o,
    output logic                                        sched_rsp_valid_o,
    input  logic                                        sched_rsp_ready_i,
    output rd_bulk_rsp_t                                chain_rsp_o,
    output logic                                        chain_rsp_valid_o,
    input  logic                                        chain_rsp_ready_i,
    output rd_bulk_rsp_t [      1:0]                    refill_rsp_o,
    output logic         [      1:0]                    refill_rsp_valid_o,
    input  logic         [      1:0]                    refill_rsp_ready_i,
    output beat_t                                       scan_src_o,
    output logic                                        scan_src_valid_o,
    input  logic                                        scan_src_ready_i
);

  localparam int unsigned IdFetch = 0;
  localparam int unsigned IdSignal = 1;
  localparam int unsigned IdSched = 2;
  localparam int unsigned RcChain = 3;
  localparam int unsigned RcRefill0 = 4;
  localparam int unsigned RcScan = 6;

  // Pushes are credited by the caller, so the FIFO readies are not needed
  /* verilator lint_off PINCONNECTEMPTY */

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
      .in_data_i  (ctrl_rsp_i),
      .in_valid_i (push_i[IdFetch]),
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
      .in_data_i  (ctrl_rsp_i),
      .in_valid_i (push_i[IdSignal]),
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
      .in_data_i  (ctrl_rsp_i),
      .in_valid_i (push_i[IdSched]),
      .in_ready_o (),
      .out_data_o (sched_rsp_o),
      .out_valid_o(sched_rsp_valid_o),
      .out_ready_i(sched_rsp_ready_i),
      .count_o    (ctrl_rsp_count[IdSched])
  );

  for (genvar c = 0; c < 3; c++) begin : g_ctrl_count
    assign count_o[c] = RspCountWidth'(ctrl_rsp_count[c]);
  end

  // Beats of a job killed after they were queued are dropped at the output
  logic       chain_head_valid;
  logic       chain_head_dead;
  logic [1:0] refill_head_valid;
  logic [1:0] refill_head_dead;

  assign chain_head_dead     = chain_head_valid && job_kill_i[chain_rsp_o.job];
  assign chain_rsp_valid_o   = chain_head_valid && !chain_head_dead;
  assign refill_head_dead[0] = refill_head_valid[0] && job_kill_i[refill_rsp_o[0].job];
  assign refill_head_dead[1] = refill_head_valid[1] && job_kill_i[refill_rsp_o[1].job];
  assign refill_rsp_valid_o  = refill_head_valid & ~refill_head_dead;

  opw_fifo #(
      .T    (rd_bulk_rsp_t),
      .Depth(RspDepth)
  ) u_chain_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (bulk_rsp_i),
      .in_valid_i (push_i[RcChain]),
      .in_ready_o (),
      .out_data_o (chain_rsp_o),
      .out_valid_o(chain_head_valid),
      .out_ready_i(chain_rsp_ready_i || chain_head_dead),
      .count_o    (count_o[RcChain])
  );

  for (genvar k = 0; k < 2; k++) begin : g_refill_rsp
    opw_fifo #(
        .T    (rd_bulk_rsp_t),
        .Depth(RspDepth)
    ) u_rsp (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_data_i  (bulk_rsp_i),
        .in_valid_i (push_i[RcRefill0+k]),
        .in_ready_o (),
        .out_data_o (refill_rsp_o[k]),
        .out_valid_o(refill_head_valid[k]),
        .out_ready_i(refill_rsp_ready_i[k] || refill_head_dead[k]),
        .count_o    (count_o[RcRefill0+k])
    );
  end

  opw_fifo #(
      .T    (beat_t),
      .Depth(RspDepth)
  ) u_scan_src (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (bulk_rsp_i.data),
      .in_valid_i (push_i[RcScan]),
      .in_ready_o (),
      .out_data_o (scan_src_o),
      .out_valid_o(scan_src_valid_o),
      .out_ready_i(scan_src_ready_i),
      .count_o    (count_o[RcScan])
  );

endmodule
