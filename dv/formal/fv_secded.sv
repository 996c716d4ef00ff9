// =============================================================================
// fv_secded.sv : Formal wrapper of the SECDED encoder and decoder
// =============================================================================

module fv_secded (
    input logic        clk_i,
    input logic [31:0] data_i,
    input logic [ 5:0] first_i,
    input logic [ 5:0] second_i,
    input logic [ 1:0] errors_i
);

  logic [38:0] code;
  logic [38:0] flips;
  logic [31:0] data;
  logic        corrected;
  logic        uncorrectable;

  opw_secded_enc u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  // No error, one error at first_i, or two at first_i and second_i
  always_comb begin
    flips = '0;
    if (errors_i != 2'd0) flips[first_i] = 1'b1;
    if (errors_i == 2'd2) flips[second_i] = 1'b1;
  end

  opw_secded_dec u_dec (
      .code_i         (code ^ flips),
      .data_o         (data),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

`ifdef FORMAL
  always_comb begin
    assume (first_i < 6'd39);
    assume (second_i < 6'd39);
    assume (first_i != second_i);
    assume (errors_i != 2'd3);
  end

  always_comb begin
    clean_data : assert (errors_i != 2'd0 || data == data_i);
    clean_flags : assert (errors_i != 2'd0 || (!corrected && !uncorrectable));
    single_data : assert (errors_i != 2'd1 || data == data_i);
    single_flags : assert (errors_i != 2'd1 || (corrected && !uncorrectable));
    double_flags : assert (errors_i != 2'd2 || (uncorrectable && !corrected));
  end
`else
  logic legal;

  assign legal = first_i < 6'd39 && second_i < 6'd39 && first_i != second_i && errors_i != 2'd3;

  clean_data :
  assert property (@(posedge clk_i) !legal || errors_i != 2'd0 || data == data_i);
  clean_flags :
  assert property (@(posedge clk_i) !legal || errors_i != 2'd0 || (!corrected && !uncorrectable));
  single_data :
  assert property (@(posedge clk_i) !legal || errors_i != 2'd1 || data == data_i);
  single_flags :
  assert property (@(posedge clk_i) !legal || errors_i != 2'd1 || (corrected && !uncorrectable));
  double_flags :
  assert property (@(posedge clk_i) !legal || errors_i != 2'd2 || (uncorrectable && !corrected));
`endif

endmodule
