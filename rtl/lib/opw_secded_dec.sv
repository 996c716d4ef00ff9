// =============================================================================
// opw_secded_dec.sv : Hsiao (39,32) SEC-DED decoder
// =============================================================================

module opw_secded_dec
  import opw_secded_pkg::*;
(
    input  logic [38:0] code_i,
    output logic [31:0] data_o,
    output logic        corrected_o,
    output logic        uncorrectable_o
);

  logic [ SecdedDataWidth-1:0] data;
  logic [SecdedCheckWidth-1:0] check;
  logic [SecdedCheckWidth-1:0] syndrome;
  logic [ SecdedDataWidth-1:0] flip;
  logic                        odd_weight;
  logic                        check_error;

  assign data  = code_i[SecdedDataWidth-1:0];
  assign check = code_i[SecdedCodeWidth-1:SecdedDataWidth];

  // Syndrome
  always_comb begin
    syndrome = check;
    for (int i = 0; i < SecdedDataWidth; i++) begin
      if (data[i]) syndrome ^= SecdedColumn[i];
    end
  end

  // Data bit to correct
  always_comb begin
    for (int i = 0; i < SecdedDataWidth; i++) begin
      flip[i] = (syndrome == SecdedColumn[i]);
    end
  end

  // Every column has odd weight, so a single error gives an odd syndrome, of
  // weight one for a check bit. An odd syndrome that matches no column
  // (weight 5 or 7, or an unused weight-three value) means three or more errors.
  assign odd_weight      = ^syndrome;
  assign check_error     = (syndrome & (syndrome - SecdedCheckWidth'(1))) == '0;
  assign data_o          = data ^ flip;
  assign corrected_o     = odd_weight && (flip != '0 || check_error);
  assign uncorrectable_o = (syndrome != '0) && !corrected_o;

endmodule
