// =============================================================================
// opw_norm_col.sv : Value windows, encoding and placement of one key column
// =============================================================================

module opw_norm_col
  import opw_pkg::*;
  import opw_norm_pkg::*;
(
    input  logic                                    clk_i,
    input  key_cfg_t                                key_i,
    input  logic                                    used_i,
    input  logic                                    valid_i,
    input  beat_t                                   beat_i,
    input  logic       [                 6:0]       offset_i,
    input  logic       [    RowsPerCycle-1:0]       nulls_i,
    output key_bytes_t                              placed0_o,
    output logic       [RowKeyBytes[1]*8-1:0]       placed1_o,
    output logic       [                 1:0][63:0] placed23_o
);

  // ===========================================================================
  // Value windows
  // ===========================================================================

  // Rows of a group share one beat. Row i starts i value widths after the
  // first, and only row 0 can hold a value wider than 16 bytes.
  logic [ValueBytes*8-1:0]       window0;
  logic [           127:0]       window1;
  logic [             1:0][63:0] window23;

  always_comb begin
    beat_t row_beat;
    row_beat    = beat_i >> (8 * offset_i);
    window0     = row_beat;
    window1     = 128'(row_beat >> (8 * key_i.width));
    window23[0] = 64'(row_beat >> (16 * key_i.width));
    window23[1] = 64'(row_beat >> (24 * key_i.width));
  end

  // ===========================================================================
  // Window register
  // ===========================================================================

  logic     [ValueBytes*8-1:0]       window0_q;
  logic     [           127:0]       window1_q;
  logic     [             1:0][63:0] window23_q;
  key_cfg_t                          key_q;
  logic                              used_q;
  logic     [RowsPerCycle-1:0]       nulls_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      window0_q  <= window0;
      window1_q  <= window1;
      window23_q <= window23;
      key_q      <= key_i;
      used_q     <= used_i;
      nulls_q    <= nulls_i;
    end
  end

  // ===========================================================================
  // Encode and place
  // ===========================================================================

  key_bytes_t [RowsPerCycle-1:0] placed;

  always_comb begin
    for (int i = 0; i < RowsPerCycle; i++) begin
      logic     [ValueBytes*8-1:0] window;
      encoded_t                    encoded;
      unique case (i)
        0:       window = window0_q;
        1:       window = {384'd0, window1_q};
        default: window = {448'd0, window23_q[i-2]};
      endcase
      encoded   = encode_column(window, key_q, nulls_q[i]);
      placed[i] = used_q ? key_bytes_t'(encoded) << (8 * key_q.offset) : '0;
    end
  end

  // The window register holds its rows until the next valid_i, so the output
  // register loads every cycle and needs no valid bit of its own
  always_ff @(posedge clk_i) begin
    placed0_o     <= placed[0];
    placed1_o     <= placed[1][RowKeyBytes[1]*8-1:0];
    placed23_o[0] <= placed[2][63:0];
    placed23_o[1] <= placed[3][63:0];
  end

endmodule
