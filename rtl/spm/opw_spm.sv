// =============================================================================
// opw_spm.sv : Banked scratchpad with SECDED and port crossbar
// =============================================================================

module opw_spm
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input  logic                       clk_i,
    input  logic                       rst_sync_ni,
    input  spm_req_t [NumSpmPorts-1:0] req_i,
    input  logic     [NumSpmPorts-1:0] req_valid_i,
    output logic     [NumSpmPorts-1:0] req_ready_o,
    output spm_rsp_t [NumSpmPorts-1:0] rsp_o,
    output logic     [NumSpmPorts-1:0] rsp_valid_o,
    output logic                       corrected_o,
    output job_err_t                   err_o,
    output logic                       err_valid_o,
    input  logic                       err_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned PendingWidth = 8;
  localparam int unsigned HitCountWidth = $clog2(SpmBanks + 1);
  localparam int unsigned LineByteShift = 6;
  localparam int unsigned SumWidth = PendingWidth + 1;

  // ===========================================================================
  // Bank decode
  // ===========================================================================

  logic     [     SpmBanks-1:0][NumSpmPorts-1:0] bank_valid;
  logic     [     SpmBanks-1:0][NumSpmPorts-1:0] bank_ready;
  spm_row_t [  NumSpmPorts-1:0]                  port_row;
  job_id_t  [  NumSpmPorts-1:0]                  port_job;
  beat_t    [SpmWriteCount-1:0]                  port_wdata;

  always_comb begin
    for (int b = 0; b < SpmBanks; b++) begin
      for (int p = 0; p < NumSpmPorts; p++) begin
        bank_valid[b][p] = req_valid_i[p] && (req_i[p].line[SpmBankWidth-1:0] == SpmBankWidth'(b));
      end
    end
    for (int p = 0; p < NumSpmPorts; p++) begin
      port_row[p] = req_i[p].line[SpmBankWidth+:SpmRowWidth];
      port_job[p] = req_i[p].job;
    end
  end

  for (genvar p = 0; p < NumSpmPorts; p++) begin : g_wdata
    if (SpmWritePorts[p]) begin : g_write_port
      assign port_wdata[spm_write_slot(p)] = req_i[p].wdata;
    end
  end

  always_comb begin
    req_ready_o = '0;
    for (int b = 0; b < SpmBanks; b++) begin
      req_ready_o = req_ready_o | bank_ready[b];
    end
  end

  // ===========================================================================
  // Request side and banks
  // ===========================================================================

  // A request is accepted in the cycle its bank grants it, and the bank
  // performs it in the next cycle, so accesses to one line are performed in
  // acceptance order across ports. A read returns five cycles after
  // acceptance. There is no response ready, so a port must issue a read only
  // when it can take the data then.

  spm_bank_req_t [SpmBanks-1:0] bank_req;
  logic          [SpmBanks-1:0] bank_req_valid;
  spm_bank_rsp_t [SpmBanks-1:0] bank_result;
  logic          [SpmBanks-1:0] bank_rsp_valid;

  for (genvar b = 0; b < SpmBanks; b++) begin : g_request
    opw_spm_request u_request (
        .clk_i           (clk_i),
        .rst_sync_ni     (rst_sync_ni),
        .req_valid_i     (bank_valid[b]),
        .req_row_i       (port_row),
        .req_job_i       (port_job),
        .req_wdata_i     (port_wdata),
        .req_ready_o     (bank_ready[b]),
        .bank_req_o      (bank_req[b]),
        .bank_req_valid_o(bank_req_valid[b])
    );
  end

  for (genvar b = 0; b < SpmBanks; b++) begin : g_bank
    opw_spm_bank #(
        .Cfg(Cfg)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_sync_ni(rst_sync_ni),
        .req_i      (bank_req[b]),
        .req_valid_i(bank_req_valid[b]),
        .rsp_o      (bank_result[b]),
        .rsp_valid_o(bank_rsp_valid[b])
    );
  end

  // ===========================================================================
  // Response side
  // ===========================================================================

  spm_rsp_t  [SpmBanks-1:0] bank_rsp;
  spm_port_t [SpmBanks-1:0] bank_rsp_port;
  job_id_t   [SpmBanks-1:0] bank_rsp_job;
  spm_line_t [SpmBanks-1:0] bank_rsp_line;

  always_comb begin
    for (int b = 0; b < SpmBanks; b++) begin
      bank_rsp[b]      = bank_result[b].rsp;
      bank_rsp_port[b] = bank_result[b].port;
      bank_rsp_job[b]  = bank_result[b].job;
      bank_rsp_line[b] = {bank_result[b].row, SpmBankWidth'(b)};
    end
  end

  for (genvar p = 0; p < NumSpmPorts; p++) begin : g_return
    if (SpmWritePorts[p]) begin : g_write_port
      assign rsp_o[p]       = '0;
      assign rsp_valid_o[p] = 1'b0;
    end else begin : g_read_port
      opw_spm_return #(
          .Port(p)
      ) u_return (
          .clk_i           (clk_i),
          .rst_sync_ni     (rst_sync_ni),
          .bank_rsp_i      (bank_rsp),
          .bank_rsp_valid_i(bank_rsp_valid),
          .bank_rsp_port_i (bank_rsp_port),
          .rsp_o           (rsp_o[p]),
          .rsp_valid_o     (rsp_valid_o[p])
      );
    end
  end

  // ===========================================================================
  // Corrected-line pulses
  // ===========================================================================

  // Several banks can correct a line in the same cycle, so the hits are
  // counted and paid out as one pulse a cycle. The count saturates at 255.
  logic [HitCountWidth-1:0] corrected_hits;
  logic [HitCountWidth-1:0] corrected_hits_q;
  logic [ PendingWidth-1:0] corrected_pending_q;
  logic [     SumWidth-1:0] corrected_sum;

  always_comb begin
    corrected_hits = '0;
    for (int b = 0; b < SpmBanks; b++) begin
      corrected_hits = corrected_hits + HitCountWidth'(bank_rsp_valid[b] && bank_rsp[b].corrected);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_hits_q <= '0;
    end else begin
      corrected_hits_q <= corrected_hits;
    end
  end

  always_comb begin
    corrected_sum = SumWidth'(corrected_pending_q) + SumWidth'(corrected_hits_q);
    if (corrected_pending_q != '0) corrected_sum = corrected_sum - SumWidth'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_pending_q <= '0;
    end else if (corrected_sum[PendingWidth]) begin
      corrected_pending_q <= '1;
    end else begin
      corrected_pending_q <= corrected_sum[PendingWidth-1:0];
    end
  end

  assign corrected_o = (corrected_pending_q != '0);

  // ===========================================================================
  // Uncorrectable errors
  // ===========================================================================

  // One pending flag a job keeps every failing job reported once, however many
  // banks see errors together. The first failing line of each job is kept.
  job_mask_t err_pending_q;
  job_mask_t err_new;
  spm_line_t err_line_q   [MaxJobs];
  spm_line_t err_line_new [MaxJobs];

  always_comb begin
    err_new      = '0;
    err_line_new = err_line_q;
    for (int b = SpmBanks - 1; b >= 0; b--) begin
      if (bank_rsp_valid[b] && bank_rsp[b].uncorrectable) begin
        err_new[bank_rsp_job[b]] = 1'b1;
        if (!err_pending_q[bank_rsp_job[b]]) begin
          err_line_new[bank_rsp_job[b]] = bank_rsp_line[b];
        end
      end
    end
  end

  logic    err_valid_q;
  job_id_t err_job_q;
  addr_t   err_addr_q;
  logic    err_load;
  job_id_t err_pick;
  logic    err_any;

  always_comb begin
    err_pick = '0;
    err_any  = 1'b0;
    for (int j = MaxJobs - 1; j >= 0; j--) begin
      if (err_pending_q[j]) begin
        err_pick = JobIdWidth'(j);
        err_any  = 1'b1;
      end
    end
  end

  assign err_load = err_any && (!err_valid_q || err_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pending_q <= '0;
      err_valid_q   <= 1'b0;
      err_job_q     <= '0;
      err_addr_q    <= '0;
    end else begin
      err_pending_q <= err_pending_q | err_new;
      if (err_load) begin
        err_pending_q[err_pick] <= err_new[err_pick];
        err_valid_q             <= 1'b1;
        err_job_q               <= err_pick;
        err_addr_q              <= addr_t'(err_line_q[err_pick]) << LineByteShift;
      end else if (err_ready_i) begin
        err_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < MaxJobs; j++) err_line_q[j] <= '0;
    end else begin
      err_line_q <= err_line_new;
    end
  end

  always_comb begin
    err_o      = '0;
    err_o.job  = err_job_q;
    err_o.code = StatusEccError;
    err_o.addr = err_addr_q;
  end

  assign err_valid_o = err_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar p = 0; p < NumSpmPorts; p++) begin : g_port_checks
    port_role :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[p] |-> req_i[p].write == SpmWritePorts[p]);

    line_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[p] |-> 32'(req_i[p].line) < (SpmBanks * Cfg.SpmBankLines));

    request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[p] && !req_ready_o[p] |=> req_valid_i[p] && $stable(
        req_i[p]
    ));
  end

  err_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_o && !err_ready_i |=> err_valid_o && $stable(
      err_o
  ));

`endif

endmodule
