// =============================================================================
// opw_hjoin_pkg.sv : Hash-join internal types and bucket line format
// =============================================================================

package opw_hjoin_pkg;

  import opw_pkg::*;

  // The constants are shared by the engine modules, and a top level built
  // without the engine uses none of them
  /* verilator lint_off UNUSEDPARAM */

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Lanes = 4;  // probes a cycle
  localparam int unsigned SlotsPerLine = 4;
  localparam int unsigned SlotWidth = 128;
  localparam int unsigned LineWidth = 512;
  localparam int unsigned ChainSlots = 3;  // data slots of a chain line
  localparam int unsigned HashBits = 22;  // hash bits a bucket choice
  localparam int unsigned BucketWidth = 16;  // buckets per half, below 64 Ki
  localparam int unsigned PtrWidth = 32;  // chain line number
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned BloomWidth = 12;  // 4 Ki filter bits
  localparam int unsigned BloomParts = 2;
  localparam int unsigned PosWidth = SpmLineWidth + 3;  // match bit of a slot
  localparam int unsigned MaxKeyWords = 9;  // 8-byte words of a 68-byte key
  localparam int unsigned TupleWidth = 20;  // tuple-store index

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [MaxSlotBytes*8-1:0] wide_t;  // a whole record, lane 0 in bits 127:0
  typedef logic [TupleWidth-1:0] tuple_t;

  // ===========================================================================
  // Slot format
  // ===========================================================================

  // A data slot holds the key (bytes 0 to 7) and the build row ID
  // (bytes 8 to 15, little-endian). For keys longer than 8 bytes it holds the
  // 64-bit hash H of the whole key as its fingerprint and the tuple-store
  // index of the whole record instead. A row ID field of all-ones marks a
  // slot that holds no tuple: it is empty when bit 63 is clear, and a chain
  // link when bit 63 is set.
  localparam logic [63:0] NoRow = '1;
  localparam slot_t EmptySlot = {NoRow, 64'd0};
  localparam line_t EmptyLine = {SlotsPerLine{EmptySlot}};

  typedef struct packed {
    logic        link;
    logic        memory;    // line number in the chain area in memory
    logic [13:0] reserved;
    logic [15:0] keys;      // key tags of the whole chain
    ptr_t        line;
  } link_t;

  // Each helper reads only the fields that it decodes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t get_slot(line_t line, int unsigned s);
    return line[s*SlotWidth+:SlotWidth];
  endfunction

  function automatic logic slot_is_data(slot_t slot);
    return slot[127:64] != NoRow;
  endfunction

  function automatic logic slot_is_link(slot_t slot);
    return slot[127:64] == NoRow && slot[63];
  endfunction

  function automatic link_t slot_link(slot_t slot);
    return link_t'(slot[63:0]);
  endfunction

  // A chain is walked only when the tag of the probe key is among its tags
  function automatic logic [3:0] key_tag(logic [63:0] key);
    logic [3:0] tag;
    tag = '0;
    for (int n = 0; n < 16; n++) tag = tag ^ key[4*n+:4];
    return tag;
  endfunction

  function automatic slot_t link_slot(link_t link);
    return {NoRow, 64'(link)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */


  // ===========================================================================
  // Records inside the engine
  // ===========================================================================

  typedef struct packed {
    logic [63:0] key;      // key bytes 0 to 7, byte 0 in bits 7:0
    logic [63:0] row_id;
    logic        is_null;
  } hj_rec_t;

  typedef struct packed {
    hj_rec_t   rec;
    spm_line_t line1;  // candidate in the lower bank half
    spm_line_t line2;  // candidate in the upper bank half
  } hj_key_t;

  // Table placement in the allocation, fixed for the build and probe passes
  typedef struct packed {
    logic [BucketWidth-1:0] half_buckets;    // buckets in each half
    spm_line_t              tuple_base;      // whole records of keys over 8 bytes
    logic                   no_room;         // buckets and tuples exceed the allocation
    spm_line_t              overflow_base;
    logic [SpmLineWidth:0]  overflow_lines;
    ptr_t                   memory_lines;    // chain lines that fit chain_bytes
    spm_line_t              bitmap_base;     // match bits, right outer joins only
    logic [SpmLineWidth:0]  bitmap_lines;
    spm_line_t              meta_line;       // chain lines used, right outer joins only
  } hj_layout_t;

  // ===========================================================================
  // Build pipeline
  // ===========================================================================

  localparam int unsigned BuildWindow = 16;  // inserts between read issue and write
  localparam int unsigned BuildWindowWidth = $clog2(BuildWindow);
  localparam int unsigned BuildWriteDepth = 3;

  // An insert with both bucket reads issued
  typedef struct packed {
    hj_rec_t                     rec;
    spm_line_t                   line1;
    spm_line_t                   line2;
    logic [BuildWindowWidth-1:0] seq;
    logic [BuildWindowWidth-1:0] window;  // inserts still unwritten at read issue
  } hj_build_pend_t;

  // Bucket line and chain line writes of one insert
  typedef struct packed {
    logic      has_bucket;
    spm_line_t bucket_line;
    line_t     bucket_data;
    logic      has_chain;
    link_t     chain_link;
    line_t     chain_data;
  } hj_build_write_t;

  // ===========================================================================
  // Probe pipeline
  // ===========================================================================

  localparam int unsigned ProbePorts = 2 * Lanes;  // two bucket reads a lane
  localparam int unsigned ProbePortWidth = $clog2(ProbePorts);

  // A probe group of up to four lanes, with the port whose read each bucket
  // takes its data from
  typedef struct packed {
    logic [Lanes-1:0]                          valid;
    logic [Lanes-1:0]                          need;
    hj_rec_t [Lanes-1:0]                       rec;
    logic [ProbePorts-1:0][ProbePortWidth-1:0] src;
    logic [ProbePorts-1:0]                     push;
    spm_line_t [ProbePorts-1:0]                line;
  } probe_group_t;

  // A long-key probe waiting for its full-key compares
  typedef struct packed {
    logic                      valid;
    logic                      need;
    hj_rec_t                   rec;
    logic [2*SlotsPerLine-1:0] compared;  // slots sent to the compare
    logic [1:0]                walk;
    link_t [1:0]               link;
    spm_line_t [1:0]           line;
    logic                      ecc;
    logic                      walk_key;  // key kept for a chain walk
  } probe_confirm_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
