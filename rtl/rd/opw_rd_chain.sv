// =============================================================================
// opw_rd_chain.sv : Read DMA chain beats on read ID 3
// =============================================================================

module opw_rd_chain
  import opw_pkg::*;
#(
    parameter type ctrl_meta_t = opw_rd_pkg::rd_ctrl_meta_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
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
    input  job_mask_t               dead_jobs_i,
    // to the chain response queue
    output rd_bulk_rsp_t            rsp_o,
    output logic                    rsp_push_o,
    output logic                    burst_end_o,
    output job_id_t                 burst_job_o
);

  // ===========================================================================
  // Beat to burst
  // ===========================================================================

  // The memory returns ID 3 in request order, so the head entry always names
  // the burst of the beat. A beat of a dead job is dropped here, and the
  // error flag of a kept beat goes to the client with its data.
  logic keep;

  assign keep = beat_valid_i && !dead_jobs_i[meta_i.job];
  assign meta_pop_o = beat_valid_i && beat_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_push_o  <= 1'b0;
      burst_end_o <= 1'b0;
    end else begin
      rsp_push_o  <= keep;
      burst_end_o <= meta_pop_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      rsp_o <= '{
          data: beat_i[AxiDataWidth-1:0],
          job: meta_i.job,
          last: beat_last_i && meta_i.last,
          error: beat_i[AxiDataWidth]
      };
      burst_job_o <= meta_i.job;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  beat_has_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> meta_valid_i);
`endif

endmodule
