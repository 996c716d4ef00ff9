// =============================================================================
// fv_cmdq.sv : Formal wrapper of opw_cmdq for the ownership check
// =============================================================================

module fv_cmdq
  import opw_pkg::*;
#(
    parameter int unsigned NumQueues = 2
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                enable_i,
    input logic         [31:0] backoff_i,
    input logic         [31:0] poll_interval_i,
    input doorbell_t           doorbell_i,
    input logic                doorbell_valid_i,
    input qreg_req_t           qreg_req_i,
    input logic                qreg_req_valid_i,
    input logic                err_event_ready_i,
    input logic                fetch_req_ready_i,
    input rd_ctrl_rsp_t        fetch_rsp_i,
    input logic                fetch_rsp_valid_i,
    input logic                signal_req_ready_i,
    input rd_ctrl_rsp_t        signal_rsp_i,
    input logic                signal_rsp_valid_i,
    input logic                wr_req_ready_i,
    input wr_ctrl_rsp_t        wr_rsp_i,
    input logic                wr_rsp_valid_i,
    input addr_t               signal_note_i,
    input logic                signal_note_valid_i,
    input logic                launch_ready_i,
    input retire_t             retire_i,
    input logic                retire_valid_i,
    input logic                abort_ready_i
);

  localparam opw_cfg_t Cfg = '{
      NumQueues: NumQueues,
      NumJobs: 2,
      SpmBankLines: 256,
      RdOutstanding: 2,
      RdRobBeats: 16,
      RdFetchPool: 1,
      RdScanCap: 2,
      RdRefillCap: 2,
      WrOutstanding: 2,
      ErrLogDepth: 2,
      MergeLeaves: 2,
      SignalPollCycles: 4,
      FetchBackoff: 4
  };

  launch_t launch;
  logic    launch_valid;

  opw_cmdq #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_sync_ni        (rst_ni),
      .enable_i           (enable_i),
      .backoff_i          (backoff_i),
      .poll_interval_i    (poll_interval_i),
      .doorbell_i         (doorbell_i),
      .doorbell_valid_i   (doorbell_valid_i),
      .doorbell_ready_o   (),
      .qreg_req_i         (qreg_req_i),
      .qreg_req_valid_i   (qreg_req_valid_i),
      .qreg_req_ready_o   (),
      .qreg_rsp_o         (),
      .qreg_rsp_valid_o   (),
      .err_event_o        (),
      .err_event_valid_o  (),
      .err_event_ready_i  (err_event_ready_i),
      .fetch_req_o        (),
      .fetch_req_valid_o  (),
      .fetch_req_ready_i  (fetch_req_ready_i),
      .fetch_rsp_i        (fetch_rsp_i),
      .fetch_rsp_valid_i  (fetch_rsp_valid_i),
      .fetch_rsp_ready_o  (),
      .signal_req_o       (),
      .signal_req_valid_o (),
      .signal_req_ready_i (signal_req_ready_i),
      .signal_rsp_i       (signal_rsp_i),
      .signal_rsp_valid_i (signal_rsp_valid_i),
      .signal_rsp_ready_o (),
      .wr_req_o           (),
      .wr_req_valid_o     (),
      .wr_req_ready_i     (wr_req_ready_i),
      .wr_rsp_i           (wr_rsp_i),
      .wr_rsp_valid_i     (wr_rsp_valid_i),
      .wr_rsp_ready_o     (),
      .signal_note_i      (signal_note_i),
      .signal_note_valid_i(signal_note_valid_i),
      .launch_o           (launch),
      .launch_valid_o     (launch_valid),
      .launch_ready_i     (launch_ready_i),
      .retire_i           (retire_i),
      .retire_valid_i     (retire_valid_i),
      .retire_ready_o     (),
      .abort_queue_o      (),
      .abort_code_o       (),
      .abort_valid_o      (),
      .abort_ready_i      (abort_ready_i),
      .perf_o             (),
      .busy_o             ()
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

`ifdef FORMAL
  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      owned_launch : assert (!launch_valid || launch.header.kind != PktInvalid);
    end
  end
`else
  owned_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !launch_valid || launch.header.kind != PktInvalid);
`endif

endmodule
