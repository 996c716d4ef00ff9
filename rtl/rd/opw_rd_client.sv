// =============================================================================
// opw_rd_client.sv : Read DMA request queues and burst splitters
// =============================================================================

module opw_rd_client
  import opw_pkg::*;
#(
    parameter type meta_t = opw_rd_pkg::rd_bulk_meta_t
) (
    input  logic                    clk_i,
    input  logic                    rst_sync_ni,
    input  job_mask_t               dead_jobs_next_i,
    input  rd_ctrl_req_t            fetch_req_i,
    input  logic                    fetch_req_valid_i,
    output logic                    fetch_req_ready_o,
    input  rd_ctrl_req_t            signal_req_i,
    input  logic                    signal_req_valid_i,
    output logic                    signal_req_ready_o,
    input  rd_ctrl_req_t            sched_req_i,
    input  logic                    sched_req_valid_i,
    output logic                    sched_req_ready_o,
    input  rd_bulk_req_t            chain_req_i,
    input  logic                    chain_req_valid_i,
    output logic                    chain_req_ready_o,
    input  rd_bulk_req_t [1:0]      refill_req_i,
    input  logic         [1:0]      refill_req_valid_i,
    output logic         [1:0]      refill_req_ready_o,
    // control requests at the AR arbiter
    output rd_ctrl_req_t [2:0]      ctrl_req_o,
    output logic         [2:0]      ctrl_req_valid_o,
    input  logic         [2:0]      ctrl_req_pop_i,
    // chain reader bursts
    output addr_t                   chain_addr_o,
    output logic         [4:0]      chain_beats_o,
    output logic                    chain_last_o,
    output meta_t                   chain_meta_o,
    output logic                    chain_valid_o,
    input  logic                    chain_take_i,
    // merge refill bursts
    output addr_t        [1:0]      refill_addr_o,
    output logic         [1:0][4:0] refill_beats_o,
    output logic         [1:0]      refill_last_o,
    output meta_t        [1:0]      refill_meta_o,
    output logic         [1:0]      refill_valid_o,
    input  logic         [1:0]      refill_take_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  job_mask_t dead_jobs_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dead_jobs_i <= '0;
    else dead_jobs_i <= dead_jobs_next_i;
  end

  localparam int unsigned IdFetch = 0;
  localparam int unsigned IdSignal = 1;
  localparam int unsigned IdSched = 2;

  // The request FIFO counts are not needed
  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // Control request inputs
  // ===========================================================================

  opw_fifo #(
      .T    (rd_ctrl_req_t),
      .Depth(2)
  ) u_fetch_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (fetch_req_i),
      .in_valid_i (fetch_req_valid_i),
      .in_ready_o (fetch_req_ready_o),
      .out_data_o (ctrl_req_o[IdFetch]),
      .out_valid_o(ctrl_req_valid_o[IdFetch]),
      .out_ready_i(ctrl_req_pop_i[IdFetch]),
      .count_o    ()
  );

  opw_fifo #(
      .T    (rd_ctrl_req_t),
      .Depth(2)
  ) u_signal_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (signal_req_i),
      .in_valid_i (signal_req_valid_i),
      .in_ready_o (signal_req_ready_o),
      .out_data_o (ctrl_req_o[IdSignal]),
      .out_valid_o(ctrl_req_valid_o[IdSignal]),
      .out_ready_i(ctrl_req_pop_i[IdSignal]),
      .count_o    ()
  );

  opw_fifo #(
      .T    (rd_ctrl_req_t),
      .Depth(2)
  ) u_sched_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (sched_req_i),
      .in_valid_i (sched_req_valid_i),
      .in_ready_o (sched_req_ready_o),
      .out_data_o (ctrl_req_o[IdSched]),
      .out_valid_o(ctrl_req_valid_o[IdSched]),
      .out_ready_i(ctrl_req_pop_i[IdSched]),
      .count_o    ()
  );

  // ===========================================================================
  // Burst splitters: chain reader and merge refills
  // ===========================================================================

  opw_rd_split #(
      .CountWidth(16),
      .meta_t    (meta_t)
  ) u_chain_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (dead_jobs_i[chain_meta_o.job]),
      .req_addr_i   (chain_req_i.addr),
      .req_beats_i  (chain_req_i.beats),
      .req_meta_i   ('{pasid: chain_req_i.pasid, job: chain_req_i.job}),
      .req_valid_i  (chain_req_valid_i),
      .req_ready_o  (chain_req_ready_o),
      .burst_addr_o (chain_addr_o),
      .burst_beats_o(chain_beats_o),
      .burst_last_o (chain_last_o),
      .burst_meta_o (chain_meta_o),
      .burst_valid_o(chain_valid_o),
      .burst_ready_i(chain_take_i)
  );

  for (genvar k = 0; k < 2; k++) begin : g_refill_split
    opw_rd_split #(
        .CountWidth(16),
        .meta_t    (meta_t)
    ) u_split (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .drop_i       (dead_jobs_i[refill_meta_o[k].job]),
        .req_addr_i   (refill_req_i[k].addr),
        .req_beats_i  (refill_req_i[k].beats),
        .req_meta_i   ('{pasid: refill_req_i[k].pasid, job: refill_req_i[k].job}),
        .req_valid_i  (refill_req_valid_i[k]),
        .req_ready_o  (refill_req_ready_o[k]),
        .burst_addr_o (refill_addr_o[k]),
        .burst_beats_o(refill_beats_o[k]),
        .burst_last_o (refill_last_o[k]),
        .burst_meta_o (refill_meta_o[k]),
        .burst_valid_o(refill_valid_o[k]),
        .burst_ready_i(refill_take_i[k])
    );
  end

endmodule
