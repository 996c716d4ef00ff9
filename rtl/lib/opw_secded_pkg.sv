// =============================================================================
// opw_secded_pkg.sv : Hsiao (39,32) parity-check columns
// =============================================================================

package opw_secded_pkg;

  localparam int unsigned SecdedDataWidth = 32;
  localparam int unsigned SecdedCheckWidth = 7;
  localparam int unsigned SecdedCodeWidth = SecdedDataWidth + SecdedCheckWidth;

  // Column of data bit i, all of weight three. Three of the 35 weight-three
  // columns are left out (0x07, 0x38, 0x49) so that every check bit covers
  // 13 or 14 data bits.
  localparam logic [SecdedCheckWidth-1:0] SecdedColumn[SecdedDataWidth] = '{
      7'b0001011,
      7'b0010011,
      7'b0100011,
      7'b1000011,
      7'b0001101,
      7'b0010101,
      7'b0100101,
      7'b1000101,
      7'b0011001,
      7'b0101001,
      7'b0110001,
      7'b1010001,
      7'b1100001,
      7'b0001110,
      7'b0010110,
      7'b0100110,
      7'b1000110,
      7'b0011010,
      7'b0101010,
      7'b1001010,
      7'b0110010,
      7'b1010010,
      7'b1100010,
      7'b0011100,
      7'b0101100,
      7'b1001100,
      7'b0110100,
      7'b1010100,
      7'b1100100,
      7'b1011000,
      7'b1101000,
      7'b1110000
  };

endpackage
