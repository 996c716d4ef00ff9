// =============================================================================
// opw_spm_return.sv : Scratchpad read response return for one port
// =============================================================================

module opw_spm_return
  import opw_pkg::*;
#(
    parameter int unsigned Port = 0,
    localparam int unsigned PortWidth = $clog2(NumSpmPorts)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_sync_ni,
    input  spm_rsp_t [SpmBanks-1:0]                bank_rsp_i,
    input  logic     [SpmBanks-1:0]                bank_rsp_valid_i,
    input  logic     [SpmBanks-1:0][PortWidth-1:0] bank_rsp_port_i,
    output spm_rsp_t                               rsp_o,
    output logic                                   rsp_valid_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // Each bank has the same fixed latency and grants a port at most once a
  // cycle, so at most one bank returns to this port in any cycle and an
  // AND-OR selects it.
  logic     [SpmBanks-1:0] hit;
  spm_rsp_t                rsp_d;

  always_comb begin
    rsp_d = '0;
    for (int b = 0; b < SpmBanks; b++) begin
      hit[b] = bank_rsp_valid_i[b] && bank_rsp_port_i[b] == PortWidth'(Port);
      if (hit[b]) rsp_d = rsp_d | bank_rsp_i[b];
    end
  end

  logic     rsp_valid_q;
  spm_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= hit != '0;
    end
  end

  // Read data is qualified by rsp_valid_o, so it needs no reset
  always_ff @(posedge clk_i) begin
    rsp_q <= rsp_d;
  end

  assign rsp_o       = rsp_q;
  assign rsp_valid_o = rsp_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  one_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit));
`endif

endmodule
