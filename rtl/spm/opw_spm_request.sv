// =============================================================================
// opw_spm_request.sv : Scratchpad request decode for one bank
// =============================================================================

module opw_spm_request
  import opw_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input  logic [NumSpmPorts-1:0][SpmBankWidth-1:0] bank_sel_i,
    input  logic [NumSpmPorts-1:0]                   req_valid_i,
    output logic [NumSpmPorts-1:0]                   bank_valid_o,
    input  logic [NumSpmPorts-1:0]                   bank_ready_i,
    output logic [NumSpmPorts-1:0]                   port_ready_o
);

  logic [NumSpmPorts-1:0] hit;

  always_comb begin
    for (int p = 0; p < NumSpmPorts; p++) begin
      hit[p]          = bank_sel_i[p] == SpmBankWidth'(Bank);
      bank_valid_o[p] = req_valid_i[p] && hit[p];
      port_ready_o[p] = bank_ready_i[p] && hit[p];
    end
  end

endmodule
