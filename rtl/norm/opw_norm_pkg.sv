// =============================================================================
// opw_norm_pkg.sv : Key normalizer types and encoding functions
// =============================================================================

package opw_norm_pkg;

  import opw_pkg::*;

  localparam int unsigned TileRows = 64;
  localparam int unsigned RowsPerCycle = 4;
  localparam int unsigned GroupLanes = 5;  // one 80-byte record or four 16-byte ones
  localparam int unsigned ValueBytes = 64;
  localparam int unsigned EncodedBytes = ValueBytes + 1;
  localparam int unsigned RecordBytes = MaxSlotBytes;
  localparam logic [ColIdWidth-1:0] RowIdColumn = ColIdWidth'(MaxColumns);
  localparam int unsigned GroupFifoDepth = 6;
  localparam int unsigned GroupCountWidth = $clog2(GroupFifoDepth + 4);

  // Key length that each row position of a group can need
  localparam int unsigned RowKeyBytes[RowsPerCycle] = '{MaxKeyBytes, 24, 8, 8};

  typedef logic [LaneBytes*8-1:0] lane_t;
  typedef logic [EncodedBytes*8-1:0] encoded_t;
  typedef logic [MaxKeyBytes*8-1:0] key_bytes_t;
  typedef logic [RecordBytes*8-1:0] record_t;

  // Per-key settings held for a pass
  typedef struct packed {
    logic [ColIdWidth-1:0] column;
    key_type_e             kind;
    logic [6:0]            width;       // value bytes, 1 to 64
    logic                  nullable;
    logic                  descending;
    logic                  nulls_last;
    logic [6:0]            per_beat;    // values in a full column beat
    logic [6:0]            offset;      // first key byte of the column
  } key_cfg_t;

  // A group of up to four rows on its way to the lane packer
  typedef struct packed {
    logic [GroupLanes-1:0][LaneBytes*8-1:0] lanes;
    logic [2:0]                             count;  // lanes used, 0 only for an empty pass
    logic                                   last;   // last group of the pass
  } group_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic logic [6:0] values_per_beat(logic [6:0] width);
    logic [6:0] count;
    count = 7'd1;
    for (int v = 2; v <= ValueBytes; v++) begin
      if (width <= 7'(ValueBytes / v)) count = 7'(v);
    end
    return count;
  endfunction

  function automatic logic is_power_of_two(logic [6:0] width);
    return (width != '0) && ((width & (width - 7'd1)) == '0);
  endfunction

  // Numeric value in sortable form: sign flip for integers, canonical zero
  // and NaN for floats, then the usual sign-magnitude fold
  function automatic logic [63:0] order_numeric(logic [63:0] value, key_type_e kind,
                                                logic [6:0] width);
    logic [63:0] bits;
    bits = value;
    unique case (kind)
      KeySint: begin
        unique case (width)
          7'd1:    bits[7] = ~bits[7];
          7'd2:    bits[15] = ~bits[15];
          7'd4:    bits[31] = ~bits[31];
          default: bits[63] = ~bits[63];
        endcase
      end
      KeyFloat32: begin
        logic [31:0] single;
        single = value[31:0];
        if (single == 32'h8000_0000) single = '0;
        if (single[30:23] == '1 && single[22:0] != '0) single = 32'h7FC0_0000;
        single = single[31] ? ~single : {1'b1, single[30:0]};
        bits   = {32'd0, single};
      end
      KeyFloat64: begin
        logic [63:0] double;
        double = value;
        if (double == 64'h8000_0000_0000_0000) double = '0;
        if (double[62:52] == '1 && double[51:0] != '0) double = 64'h7FF8_0000_0000_0000;
        bits = double[63] ? ~double : {1'b1, double[62:0]};
      end
      default: ;
    endcase
    return bits;
  endfunction

  // Encoded bytes of one key column, byte 0 first in the key: the optional
  // null byte, then the value most significant byte first (strings as stored)
  // Only the type fields of the key settings are read here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic encoded_t encode_column(logic [ValueBytes*8-1:0] window, key_cfg_t key,
                                             logic is_null);
    encoded_t                    encoded;
    logic     [            63:0] ordered;
    logic     [ValueBytes*8-1:0] value;
    logic     [             7:0] null_byte;

    value   = '0;
    ordered = order_numeric(window[63:0], key.kind, key.width);
    for (int b = 0; b < ValueBytes; b++) begin
      if (7'(b) < key.width) begin
        if (key.kind == KeyString) value[8*b+:8] = window[8*b+:8];
        else if (b < 8) value[8*b+:8] = ordered[8*(int'(key.width)-1-b)+:8];
        if (key.descending) value[8*b+:8] = ~value[8*b+:8];
        if (is_null) value[8*b+:8] = '0;
      end
    end

    null_byte = {7'd0, is_null ^ !key.nulls_last};
    encoded   = '0;
    if (key.nullable) encoded = {value, null_byte};
    else encoded[ValueBytes*8-1:0] = value;
    return encoded;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
