// =============================================================================
// opw_spm_request_layout.sv : One bank request slice between port flops
// =============================================================================

module opw_spm_request_layout
  import opw_pkg::*;
(
    input  logic                                     clk_i,
    input  logic [NumSpmPorts-1:0][SpmBankWidth-1:0] bank_sel_i,
    input  logic [NumSpmPorts-1:0]                   req_valid_i,
    output logic [NumSpmPorts-1:0]                   bank_valid_o,
    input  logic [NumSpmPorts-1:0]                   bank_ready_i,
    output logic [NumSpmPorts-1:0]                   port_ready_o
);

  // The slice is combinational and has no clock, so the shared constraint
  // file cannot time it alone. The flops stand in for the engine and bank
  // flops on either side, and the slice is timed between them.
  logic [NumSpmPorts-1:0][SpmBankWidth-1:0] bank_sel_q;
  logic [NumSpmPorts-1:0]                   req_valid_q;
  logic [NumSpmPorts-1:0]                   bank_ready_q;
  logic [NumSpmPorts-1:0]                   bank_valid;
  logic [NumSpmPorts-1:0]                   port_ready;

  always_ff @(posedge clk_i) begin
    bank_sel_q   <= bank_sel_i;
    req_valid_q  <= req_valid_i;
    bank_ready_q <= bank_ready_i;
    bank_valid_o <= bank_valid;
    port_ready_o <= port_ready;
  end

  opw_spm_request #(
      .Bank(0)
  ) u_request (
      .bank_sel_i  (bank_sel_q),
      .req_valid_i (req_valid_q),
      .bank_valid_o(bank_valid),
      .bank_ready_i(bank_ready_q),
      .port_ready_o(port_ready)
  );

endmodule
