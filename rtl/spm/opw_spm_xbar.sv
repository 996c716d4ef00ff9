// =============================================================================
// opw_spm_xbar.sv : Scratchpad request decode and response return
// =============================================================================

module opw_spm_xbar
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg,
    parameter logic [NumSpmPorts-1:0] WritePorts = '0,
    localparam int unsigned PortWidth = $clog2(NumSpmPorts)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // engine ports
    input  spm_req_t [NumSpmPorts-1:0]                  req_i,
    input  logic     [NumSpmPorts-1:0]                  req_valid_i,
    output logic     [NumSpmPorts-1:0]                  req_ready_o,
    output spm_rsp_t [NumSpmPorts-1:0]                  rsp_o,
    output logic     [NumSpmPorts-1:0]                  rsp_valid_o,
    // banks
    output logic     [   SpmBanks-1:0][NumSpmPorts-1:0] bank_valid_o,
    input  logic     [   SpmBanks-1:0][NumSpmPorts-1:0] bank_ready_i,
    input  spm_rsp_t [   SpmBanks-1:0]                  bank_rsp_i,
    input  logic     [   SpmBanks-1:0]                  bank_rsp_valid_i,
    input  logic     [   SpmBanks-1:0][  PortWidth-1:0] bank_rsp_port_i
);

  // ===========================================================================
  // Request decode
  // ===========================================================================

  always_comb begin
    bank_valid_o = '0;
    req_ready_o  = '0;
    for (int p = 0; p < NumSpmPorts; p++) begin
      for (int b = 0; b < SpmBanks; b++) begin
        if (req_i[p].line[SpmBankWidth-1:0] == SpmBankWidth'(b)) begin
          bank_valid_o[b][p] = req_valid_i[p];
          req_ready_o[p]     = bank_ready_i[b][p];
        end
      end
    end
  end

  // ===========================================================================
  // Response return
  // ===========================================================================

  // Each bank has the same fixed latency and a port is granted at most once a
  // cycle, so at most one bank returns to a given port in any cycle
  logic     [NumSpmPorts-1:0][SpmBanks-1:0] hit;
  spm_rsp_t [NumSpmPorts-1:0]               rsp_d;

  always_comb begin
    for (int p = 0; p < NumSpmPorts; p++) begin
      rsp_d[p] = '0;
      for (int b = 0; b < SpmBanks; b++) begin
        hit[p][b] = bank_rsp_valid_i[b] && (bank_rsp_port_i[b] == PortWidth'(p)) && !WritePorts[p];
        if (hit[p][b]) rsp_d[p] = rsp_d[p] | bank_rsp_i[b];
      end
    end
  end

  logic     [NumSpmPorts-1:0] rsp_valid_q;
  spm_rsp_t [NumSpmPorts-1:0] rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      for (int p = 0; p < NumSpmPorts; p++) begin
        rsp_valid_q[p] <= (hit[p] != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_q <= rsp_d;
  end

  assign rsp_o       = rsp_q;
  assign rsp_valid_o = rsp_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar p = 0; p < NumSpmPorts; p++) begin : g_port_checks
    one_return :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit[p]));

    line_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[p] |-> 32'(req_i[p].line) < (SpmBanks * Cfg.SpmBankLines));

    request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[p] && !req_ready_o[p] |=> req_valid_i[p] && $stable(
        req_i[p]
    ));
  end
`endif

endmodule
