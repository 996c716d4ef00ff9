// =============================================================================
// opw_err_pick.sv : Per-job error reports, lowest job first
// =============================================================================

module opw_err_pick
  import opw_pkg::*;
#(
    parameter status_e Code = StatusMemoryError
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // report of a job, taken in the cycle it is valid
    input  logic                        report_i,
    input  job_id_t                     job_i,
    input  logic     [AxiAddrWidth-7:0] beat_addr_i,
    // error output
    output job_err_t                    err_o,
    output logic                        err_valid_o,
    input  logic                        err_ready_i
);

  localparam int unsigned BeatAddrWidth = AxiAddrWidth - 6;

  job_mask_t                     pending_q;
  logic      [BeatAddrWidth-1:0] addr_q      [MaxJobs];
  logic                          err_valid_q;
  job_err_t                      err_q;
  job_id_t                       pick;
  logic                          load;

  assign load = !err_valid_q || err_ready_i;

  always_comb begin
    pick = '0;
    for (int j = MaxJobs - 1; j >= 0; j--) begin
      if (pending_q[j]) pick = job_id_t'(j);
    end
  end

  // A report and the pick of the same job never meet: each job reports once
  // until its kill ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      err_valid_q <= 1'b0;
    end else begin
      if (report_i) pending_q[job_i] <= 1'b1;
      if (load) begin
        err_valid_q <= (pending_q != '0);
        if (pending_q != '0) pending_q[pick] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_i) addr_q[job_i] <= beat_addr_i;
    if (load && (pending_q != '0)) begin
      err_q <= '{job: pick, code: Code, addr: {addr_q[pick], 6'd0}};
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

  report_not_picked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_i && load && pending_q != '0 |-> pick != job_i);
`endif

endmodule
