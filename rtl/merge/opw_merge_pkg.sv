// =============================================================================
// opw_merge_pkg.sv : Merge tree internal types and helpers
// =============================================================================

package opw_merge_pkg;

  import opw_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Leaves = MaxMergeWays;
  localparam int unsigned LeafWidth = $clog2(Leaves);
  localparam int unsigned StoreLines = 32;  // covers fetch to release for one leaf at a line a cycle
  localparam int unsigned StoreLineWidth = $clog2(StoreLines);
  localparam int unsigned StoreLaneWidth = StoreLineWidth + 2;
  localparam int unsigned StoreRows = Leaves * StoreLines / 2;  // even and odd RAMs
  localparam int unsigned StoreRowWidth = $clog2(StoreRows);
  localparam int unsigned CodeWidth = 64;
  localparam int unsigned LaneWidth = LaneBytes * 8;
  localparam int unsigned SlotLanes = MaxSlotBytes / LaneBytes;
  localparam int unsigned RunWidth = 40;  // lanes and lines of one leaf run
  localparam int unsigned RootWidth = 4;  // codes a round at the root
  localparam int unsigned SubtreeLeaves = 4;  // leaves of one layout unit
  localparam int unsigned FetchGroupLeaves = 4;  // leaves of one fetch layout unit
  localparam int unsigned FetchGroups = Leaves / FetchGroupLeaves;
  // Code entries of one leaf ring. A power of two, because code RAM slots wrap
  // with the ring pointers.
  localparam int unsigned CodeDepth = 8;
  localparam int unsigned CodeSlotWidth = $clog2(CodeDepth);
  localparam int unsigned Subtrees = Leaves / SubtreeLeaves;
  localparam int unsigned PackLanes = 5;  // lanes into the packer a cycle
  localparam int unsigned KeyBytes = MaxSlotBytes - 8;  // key and padding ahead of the row ID
  localparam int unsigned ChunkBytes = 7;  // value bytes of an offset-value code
  localparam int unsigned KeyChunks = (KeyBytes + ChunkBytes - 1) / ChunkBytes;

  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [LeafWidth-1:0] leaf_t;
  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [StoreLaneWidth-1:0] store_lane_t;
  typedef logic [StoreLineWidth-1:0] store_line_t;
  typedef logic [RunWidth-1:0] run_count_t;
  typedef logic [2:0] slot_lanes_t;  // lanes a record, 1 to 5
  typedef logic [KeyBytes*8-1:0] key_t;  // byte 0 in bits 7:0
  typedef logic [ChunkBytes*8-1:0] value_t;
  typedef logic [$clog2(KeyChunks)-1:0] chunk_index_t;

  // ===========================================================================
  // Tree element
  // ===========================================================================

  // A record code with its leaf and storage position, or an end-of-set marker
  typedef struct packed {
    logic        end_mark;
    logic        last;      // last record of its leaf run
    store_lane_t lane;
    leaf_t       leaf;
    code_t       code;
  } elem_t;

  // Up to four consecutive records of one leaf, packed from element 0. Long
  // keys move one record at a time in element 0.
  typedef struct packed {
    logic                  end_mark;
    leaf_t                 leaf;
    store_lane_t           lane;      // lane of element 0
    logic [RootWidth-1:0]  mask;
    logic [RootWidth-1:0]  last;
    code_t [RootWidth-1:0] code;
  } burst_t;

  // ===========================================================================
  // Leaf fetch
  // ===========================================================================

  typedef logic [CodeSlotWidth-1:0] code_slot_t;
  typedef code_t [LanesPerBeat-1:0] line_codes_t;

  // One stored line of a leaf ring, or an end-only entry
  typedef struct packed {
    logic [LanesPerBeat-1:0] start_mask;
    logic [LanesPerBeat-1:0] last_mask;
    store_line_t             line;
    logic                    spill;
    logic                    set_end;
  } code_entry_t;

  // Next read of a leaf, offered to the pick
  typedef struct packed {
    spm_line_t               line;        // input area line of a run generation pass
    store_line_t             store_line;
    logic [LanesPerBeat-1:0] start_mask;
    logic [LanesPerBeat-1:0] last_mask;
    logic                    spill;
    logic                    run_end;
    logic                    half;
    logic                    run_first;
  } fetch_plan_t;

  // ===========================================================================
  // Leaf runs and sets
  // ===========================================================================

  typedef struct packed {
    spm_line_t  line;        // first scratchpad line (input area)
    logic [1:0] first_lane;  // lane of the first record in that line
    run_count_t lanes;       // 0 for an empty run
  } leaf_run_t;

  typedef logic [AxiAddrWidth-7:0] mem_line_t;

  typedef struct packed {
    mem_line_t  line;        // first 64-byte line in memory
    logic [1:0] first_lane;
    run_count_t lines;       // 0 for an empty run
  } mem_run_t;

  typedef struct packed {
    logic run_last;
    logic pass_last;
  } set_info_t;

  // Full-key compare between two heads with equal codes
  typedef struct packed {
    leaf_t       leaf_a;
    store_lane_t lane_a;
    leaf_t       leaf_b;
    store_lane_t lane_b;
  } tie_req_t;

  // Packer input: up to five lanes, or the end of a set
  typedef struct packed {
    logic                           end_mark;
    logic [2:0]                     count;     // valid lanes from lane 0
    logic [2:0]                     records;   // records among them
    logic [PackLanes*LaneWidth-1:0] data;
  } pack_item_t;

  typedef struct packed {
    logic [15:0] records;
    logic        run_last;
    logic        pass_last;
  } set_end_t;

  // Packed beat with the closing set on its last beat
  typedef struct packed {
    slot_beat_t beat;
    set_end_t   set_end;
  } out_beat_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // A burst without its first n elements
  function automatic burst_t burst_drop(burst_t burst, logic [1:0] n);
    burst_t rest;
    rest      = burst;
    rest.mask = burst.mask >> n;
    rest.last = burst.last >> n;
    rest.code = burst.code >> (CodeWidth * 32'(n));
    rest.lane = burst.lane + store_lane_t'(n);
    return rest;
  endfunction

  // Element k of a burst
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic elem_t burst_elem(burst_t burst, int unsigned k);
    elem_t elem;
    elem.end_mark = 1'b0;
    elem.last     = burst.last[k];
    elem.lane     = burst.lane + store_lane_t'(k);
    elem.leaf     = burst.leaf;
    elem.code     = burst.code[k];
    return elem;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Tree position of a set's leaf. Bit reversal spreads a set of few ways over
  // every subtree, and it is its own inverse, so it also gives the leaf's rank
  // in the set from its position. Equal keys go out in rank order.
  function automatic leaf_t rank_of(leaf_t leaf);
    leaf_t rank;
    for (int b = 0; b < LeafWidth; b++) rank[b] = leaf[LeafWidth-1-b];
    return rank;
  endfunction

  // Key code: the first eight slot bytes, byte 0 most significant
  function automatic code_t lane_code(lane_t lane);
    code_t code;
    for (int b = 0; b < 8; b++) begin
      code[63-8*b-:8] = lane[8*b+:8];
    end
    return code;
  endfunction

  // Key of a record that starts at bit 0, zero from the row ID on
  function automatic key_t record_key(key_t bytes, slot_lanes_t lanes);
    key_t key;
    for (int b = 0; b < int'(KeyBytes); b++) begin
      key[8*b+:8] = (b + 8 < 16 * int'(lanes)) ? bytes[8*b+:8] : 8'd0;
    end
    return key;
  endfunction

  // Chunk c of a key, first byte most significant
  function automatic value_t key_chunk(key_t key, int unsigned c);
    value_t chunk;
    for (int j = 0; j < int'(ChunkBytes); j++) begin
      chunk[8*(ChunkBytes-1-j)+:8] = (c * ChunkBytes + j < KeyBytes) ?
          key[8*(c*ChunkBytes+j)+:8] : 8'd0;
    end
    return chunk;
  endfunction

  // Offset-value code from the chunk index and value. A larger index means a
  // longer prefix shared with the base and so a smaller key. Code 0 is a key
  // equal to its base.
  function automatic code_t chunk_code(chunk_index_t index, value_t value);
    return {~8'(index), value};
  endfunction

  // Code of a key against the key before it, or against no key at all at the
  // start of a run, which differs from every key in chunk 0
  function automatic code_t offset_code(key_t base, key_t key, logic first);
    code_t code;
    code = '0;
    for (int c = KeyChunks - 1; c >= 0; c--) begin
      if ((first && c == 0) || (!first && key_chunk(base, c) != key_chunk(key, c))) begin
        code = chunk_code(chunk_index_t'(c), key_chunk(key, c));
      end
    end
    return code;
  endfunction

  // Storage rows of the line holding a record start and of the line after it,
  // even row first
  function automatic logic [2*StoreRowWidth-1:0] rows_of(leaf_t leaf, store_line_t line);
    logic [StoreLineWidth-2:0] even;
    even = (StoreLineWidth - 1)'((line + store_line_t'(1)) >> 1);
    return {leaf, even, leaf, line[StoreLineWidth-1:1]};
  endfunction

  // x times lanes a record (1 to 5) with shifts and adds
  function automatic logic [63:0] times_lanes(logic [63:0] x, slot_lanes_t n);
    logic [63:0] result;
    result = '0;
    if (n[0]) result = result + x;
    if (n[1]) result = result + (x << 1);
    if (n[2]) result = result + (x << 2);
    return result;
  endfunction

  // (value) mod n for value up to 8 and n from 1 to 5
  function automatic logic [2:0] small_mod(logic [3:0] value, slot_lanes_t n);
    logic [3:0] rest;
    rest = value;
    for (int i = 0; i < 8; i++) begin
      if (rest >= {1'b0, n}) rest = rest - {1'b0, n};
    end
    return rest[2:0];
  endfunction

endpackage
