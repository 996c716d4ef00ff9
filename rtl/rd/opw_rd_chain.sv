// =============================================================================
// opw_rd_chain.sv : Read DMA chain beats on read ID 3
// =============================================================================

module opw_rd_chain
  import opw_pkg::*;
#(
    parameter int unsigned Depth       = opw_rd_pkg::RdChainRspDepth,
    parameter type         ctrl_meta_t = opw_rd_pkg::rd_ctrl_meta_t
) (
    input  logic                    clk_i,
    input  logic                    rst_sync_ni,
    // beats of read ID 3 from the R capture
    input  logic [AxiDataWidth:0]   beat_i,
    input  logic                    beat_last_i,
    input  logic                    beat_valid_i,
    // burst metadata in request order, of which the address and tag are
    // not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_meta_t              meta_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    meta_valid_i,
    output logic                    meta_pop_o,
    input  job_mask_t               dead_jobs_next_i,
    input  job_mask_t               job_kill_next_i,
    // chain client
    output rd_bulk_rsp_t            rsp_o,
    output logic                    rsp_valid_o,
    input  logic                    rsp_ready_i,
    // last beat of each burst, kept or dropped
    output logic                    burst_end_o,
    output job_id_t                 burst_job_o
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

  job_mask_t job_kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) job_kill_i <= '0;
    else job_kill_i <= job_kill_next_i;
  end

  // ===========================================================================
  // Beat to burst
  // ===========================================================================

  // The memory returns ID 3 in request order, so the head entry always names
  // the burst of the beat. A beat of a dead job is dropped here, and the
  // error flag of a kept beat goes to the client with its data.
  logic         keep;
  logic         push_q;
  rd_bulk_rsp_t beat_q;

  assign keep = beat_valid_i && !dead_jobs_i[meta_i.job];
  assign meta_pop_o = beat_valid_i && beat_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q      <= 1'b0;
      burst_end_o <= 1'b0;
    end else begin
      push_q      <= keep;
      burst_end_o <= meta_pop_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      beat_q <= '{
          data: beat_i[AxiDataWidth-1:0],
          job: meta_i.job,
          last: beat_last_i && meta_i.last,
          error: beat_i[AxiDataWidth]
      };
      burst_job_o <= meta_i.job;
    end
  end

  // ===========================================================================
  // Response queue
  // ===========================================================================

  // The walker takes every beat, because it reserved ring room for the burst
  // at issue. The queue covers the unmatched scan, which holds a few
  // single-beat reads and may stall on its output. Beats of a job killed
  // after they were queued are dropped at the head.
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                  head_valid;
  logic                  head_dead;
  logic [CountWidth-1:0] count;

  assign head_dead   = head_valid && job_kill_i[rsp_o.job];
  assign rsp_valid_o = head_valid && !head_dead;

  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (rd_bulk_rsp_t),
      .Depth(Depth)
  ) u_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (beat_q),
      .in_valid_i (push_q),
      .in_ready_o (),
      .out_data_o (rsp_o),
      .out_valid_o(head_valid),
      .out_ready_i(rsp_ready_i || head_dead),
      .count_o    (count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_q |-> 32'(count) < Depth);

  beat_has_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> meta_valid_i);
`endif

endmodule
