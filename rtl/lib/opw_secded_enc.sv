// =============================================================================
// opw_secded_enc.sv : Hsiao (39,32) SEC-DED encoder
// =============================================================================

module opw_secded_enc
  import opw_secded_pkg::*;
(
    input  logic [31:0] data_i,
    output logic [38:0] code_o
);

  logic [SecdedCheckWidth-1:0] check;

  always_comb begin
    check = '0;
    for (int i = 0; i < SecdedDataWidth; i++) begin
      if (data_i[i]) check ^= SecdedColumn[i];
    end
  end

  assign code_o = {check, data_i};

endmodule
