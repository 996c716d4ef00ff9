// =============================================================================
// opw_filt_pkg.sv : Row filter types and value encoding
// =============================================================================

package opw_filt_pkg;

  import opw_pkg::*;

  // Each filter module uses a few of these, and none is used before the top
  // level instantiates the filter
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned TileRows = 64;
  localparam int unsigned FiltLanes = 4;
  localparam int unsigned InSlots = 16;
  localparam int unsigned MaxChunks = 8;
  localparam int unsigned PredWords = InSlots * MaxChunks;
  localparam int unsigned PredWordWidth = 7;
  localparam int unsigned WordAddrWidth = 10;  // predicate and word of its constants
  localparam int unsigned PredIdWidth = 3;
  localparam int unsigned MaskDepth = 4;

  // Bytes of one lane: six 3-byte or three 7-byte values at most, or a
  // 16-byte step of a long-value beat and the 7 bytes after it
  localparam int unsigned LaneValueBytes = 23;

  // Beats queued at each evaluator. About five hold the part of a tile of
  // 8-byte values that arrives while the evaluator is still on the first
  // half, and eight put the queue in RAM rather than flops. The depth must
  // be a power of two because the queue pointers wrap freely.
  localparam int unsigned BeatDepth = 8;
  localparam int unsigned RecordDepth = 32;

  // First constant probed by the chunk search of a long IN
  localparam logic [3:0] FirstProbe = 4'd7;

  // Row slots written by one load word. Lane i compares with slots 2i and
  // 2i+1, so c0 of a short compare goes to every even slot and c1 to every
  // odd slot below 8.
  localparam logic [InSlots-1:0] EvenSlots = 16'h0055;
  localparam logic [InSlots-1:0] OddSlots = 16'h00AA;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [63:0] word_t;
  typedef logic [InSlots-1:0][63:0] const_row_t;
  typedef logic [FiltLanes-1:0][8*LaneValueBytes-1:0] lane_beat_t;

  typedef enum logic [2:0] {
    OpEq    = 3'd0,
    OpLt    = 3'd1,
    OpLe    = 3'd2,
    OpGt    = 3'd3,
    OpGe    = 3'd4,
    OpRange = 3'd5,
    OpIn    = 3'd6
  } pred_op_e;

  // Decoded predicate held for the pass
  typedef struct packed {
    logic [2:0] column;
    logic [2:0] kind;
    pred_op_e   op;
    logic       negate;
    logic       table_sel;
    logic [4:0] count;      // constants held, 1 to 16
    logic [6:0] width;      // value bytes, 1 to 64
    logic [3:0] chunks;     // 8-byte words a constant, 1 to 8
  } pred_t;

  // Column beat as kept for evaluation
  typedef struct packed {
    lane_beat_t  lanes;
    logic [63:0] nulls;
    logic [6:0]  count;
    logic        tile_last;
    logic        scan_last;
  } eval_beat_t;

  // Beat at the head of an evaluator queue
  typedef struct packed {
    lane_beat_t  lanes;
    logic [63:0] nulls;
    logic [6:0]  count;
    logic        tile_last;
  } queued_beat_t;

  typedef struct packed {
    logic [TileRows-1:0] bits;
    logic [6:0]          rows;
  } tile_mask_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic word_t byte_swap(word_t value);
    word_t swapped;
    for (int b = 0; b < 8; b++) swapped[8*b+:8] = value[8*(7-b)+:8];
    return swapped;
  endfunction

  // Short values (width 1 to 8) go lane by lane, so that value 4g+i of the
  // beat is at byte g*width of lane i. A width code of 0 marks long values,
  // and lane i then holds beat bytes 16i on, so that any 8-byte chunk is one
  // lane at a shift under 16 bytes.
  function automatic lane_beat_t lane_major(beat_t data, logic [3:0] width);
    lane_beat_t lanes;
    lanes = '0;
    for (int i = 0; i < FiltLanes; i++) begin
      for (int d = 0; d < LaneValueBytes; d++) begin
        if (16 * i + d < 64) lanes[i][8*d+:8] = data[8*(16*i+d)+:8];
      end
    end
    for (int w = 1; w <= 8; w++) begin
      if (width == 4'(w)) begin
        lanes = '0;
        for (int i = 0; i < FiltLanes; i++) begin
          for (int d = 0; d < LaneValueBytes; d++) begin
            int source;
            source = (4 * (d / w) + i) * w + d % w;
            if (source < 64) lanes[i][8*d+:8] = data[8*source+:8];
          end
        end
      end
    end
    return lanes;
  endfunction

  // Low bytes kept in a little-endian word
  function automatic word_t low_bytes(logic [3:0] bytes);
    word_t mask;
    for (int b = 0; b < 8; b++) mask[8*b+:8] = (4'(b) < bytes) ? 8'hFF : 8'h00;
    return mask;
  endfunction

  function automatic logic width_valid(logic [2:0] kind, logic [7:0] width);
    unique case (kind)
      3'd0, 3'd1: return width == 8'd1 || width == 8'd2 || width == 8'd4 || width == 8'd8;
      3'd2:       return width == 8'd4;
      3'd3:       return width == 8'd8;
      3'd4:       return width != 8'd0 && width <= 8'd64;
      default:    return 1'b0;
    endcase
  endfunction

  // Normalized value of a column value of up to 8 bytes, first memcmp byte in
  // the top byte and zero below the width. The raw value is little-endian. A
  // chunk of a longer string keeps all 8 bytes.
  // Numbers are placed at the top first, so that integers and both float
  // formats share one sign bit, one zero and one NaN check.
  function automatic word_t normalize(word_t raw, logic [2:0] kind, logic [6:0] width);
    word_t value;
    word_t top;
    logic  single;
    logic  nan;
    value = raw & low_bytes((width > 7'd8) ? 4'd8 : width[3:0]);
    if (kind == 3'd4) return byte_swap(value);

    unique case (width)
      7'd1:    top = {value[7:0], 56'd0};
      7'd2:    top = {value[15:0], 48'd0};
      7'd4:    top = {value[31:0], 32'd0};
      default: top = value;
    endcase
    if (kind == 3'd0) return top;
    if (kind == 3'd1) return {~top[63], top[62:0]};

    // Floats: -0.0 as +0.0 and one NaN
    single = (kind == 3'd2);
    if (single) nan = (top[62:55] == '1) && (top[54:32] != '0);
    else nan = (top[62:52] == '1) && (top[51:0] != '0);
    if (top == 64'h8000_0000_0000_0000) top = '0;
    if (nan) top = single ? 64'h7FC0_0000_0000_0000 : 64'h7FF8_0000_0000_0000;
    top = top[63] ? ~top : {1'b1, top[62:0]};
    if (single) top[31:0] = '0;
    return top;
  endfunction

  // Predicate result from the comparison with c0 and, for RANGE, c1
  function automatic logic op_result(pred_op_e op, logic lt0, logic eq0, logic lt1, logic eq1);
    unique case (op)
      OpEq:    return eq0;
      OpLt:    return lt0;
      OpLe:    return lt0 || eq0;
      OpGt:    return !lt0 && !eq0;
      OpGe:    return !lt0;
      OpRange: return !lt0 && (lt1 || eq1);
      default: return 1'b0;
    endcase
  endfunction

  // Pass state, kept alike by the front and the column route
  typedef enum logic [1:0] {
    FiltIdle,
    FiltLoad,
    FiltPass,
    FiltDrain
  } filt_state_e;

endpackage
