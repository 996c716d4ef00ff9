// =============================================================================
// opw_spm_request.sv : Scratchpad bank arbiter and grant register
// =============================================================================

module opw_spm_request
  import opw_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_sync_ni,
    input  logic          [  NumSpmPorts-1:0] req_valid_i,
    input  spm_row_t      [  NumSpmPorts-1:0] req_row_i,
    input  job_id_t       [  NumSpmPorts-1:0] req_job_i,
    input  beat_t         [SpmWriteCount-1:0] req_wdata_i,
    output logic          [  NumSpmPorts-1:0] req_ready_o,
    output spm_bank_req_t                     bank_req_o,
    output logic                              bank_req_valid_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  typedef struct packed {
    spm_row_t row;
    job_id_t  job;
  } grant_t;

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  grant_t    [NumSpmPorts-1:0] port_grant;
  grant_t                      grant;
  logic                        grant_valid;
  logic                        grant_taken;
  spm_port_t                   grant_port;
  logic                        active_q;

  // Grants are held off until the first edge after reset, because the
  // arbiter's ready is combinational and must stay low while in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign grant_taken = grant_valid && active_q;

  always_comb begin
    for (int p = 0; p < NumSpmPorts; p++) begin
      port_grant[p].row = req_row_i[p];
      port_grant[p].job = req_job_i[p];
    end
  end

  opw_rr_arb #(
      .T(grant_t),
      .N(NumSpmPorts)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i (port_grant),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .out_data_o (grant),
      .out_valid_o(grant_valid),
      .out_ready_i(active_q),
      .out_index_o(grant_port)
  );

  // ===========================================================================
  // Write data select
  // ===========================================================================

  // The one-hot ready selects the data, so only the write ports enter the
  // multiplexer and read ports have no data inputs at all
  beat_t [NumSpmPorts-1:0] port_wdata;
  beat_t                   grant_wdata;

  for (genvar p = 0; p < NumSpmPorts; p++) begin : g_wdata
    if (SpmWritePorts[p]) begin : g_write_port
      localparam int unsigned Slot = spm_write_slot(p);
      assign port_wdata[p] = req_wdata_i[Slot] & {AxiDataWidth{req_ready_o[p]}};
    end else begin : g_read_port
      assign port_wdata[p] = '0;
    end
  end

  always_comb begin
    grant_wdata = '0;
    for (int p = 0; p < NumSpmPorts; p++) begin
      grant_wdata = grant_wdata | port_wdata[p];
    end
  end

  // ===========================================================================
  // Grant register
  // ===========================================================================

  logic      bank_valid_q;
  logic      bank_write_q;
  spm_row_t  bank_row_q;
  spm_port_t bank_port_q;
  job_id_t   bank_job_q;
  beat_t     bank_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_valid_q <= 1'b0;
      bank_write_q <= 1'b0;
      bank_row_q   <= '0;
      bank_port_q  <= '0;
      bank_job_q   <= '0;
    end else begin
      bank_valid_q <= grant_taken;
      if (grant_taken) begin
        bank_write_q <= SpmWritePorts[grant_port];
        bank_row_q   <= grant.row;
        bank_port_q  <= grant_port;
        bank_job_q   <= grant.job;
      end
    end
  end

  // Write data loads every cycle, because the valid bit travels beside it and
  // an enable would cost a multiplexer on every bit
  always_ff @(posedge clk_i) begin
    bank_wdata_q <= grant_wdata;
  end

  always_comb begin
    bank_req_o.write = bank_write_q;
    bank_req_o.row   = bank_row_q;
    bank_req_o.port  = bank_port_q;
    bank_req_o.job   = bank_job_q;
    bank_req_o.wdata = bank_wdata_q;
  end

  assign bank_req_valid_o = bank_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_ready_o));

  grant_follows_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_ready_o & ~req_valid_i) == '0);

  grant_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_ready_o != '0) |=> bank_req_valid_o && bank_req_o.port == $past(
      grant_port
  ));
`endif

endmodule
