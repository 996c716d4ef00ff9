// =============================================================================
// opw_part_pkg.sv : Partitioner widths, groups and staging types
// =============================================================================

package opw_part_pkg;

  import opw_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned MaxPartBits = 10;
  localparam int unsigned MaxParts = 1 << MaxPartBits;
  localparam int unsigned GroupRecords = 4;
  localparam int unsigned WindowLanes = 5;
  localparam int unsigned LaneWidth = 8 * LaneBytes;
  localparam int unsigned CountWidth = 40;
  localparam int unsigned LineWidth = 42;
  localparam int unsigned StagedWidth = 5;
  localparam int unsigned RingWidth = 7;
  localparam int unsigned PageLines = PageBytes / BeatBytes;
  localparam int unsigned FlushEntries = 32;
  localparam int unsigned BeatBufDepth = 32;
  localparam int unsigned HashLatency = 5;

  // Records a cycle that are hashed, each lane holding one 64-bit multiplier
  localparam int unsigned HashLanes = 4;

  // Scatter banks, each owning the partitions of one value of the low bits
  localparam int unsigned ScatterBanks = 8;
  localparam int unsigned BankBits = 3;
  localparam int unsigned BankDepth = MaxParts / ScatterBanks;
  localparam int unsigned BankQueueDepth = 4;
  localparam int unsigned BankCountWidth = $clog2(BankQueueDepth + 1);

  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [MaxPartBits-1:0] part_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [StagedWidth-1:0] staged_t;
  typedef logic [RingWidth-1:0] ring_t;
  typedef logic [2:0] lanes_t;
  typedef logic [LanesPerBeat-1:0] lane_mask_t;
  typedef logic [MaxPartBits-BankBits-1:0] bank_addr_t;
  typedef logic [BankCountWidth-1:0] bank_count_t;

  // ===========================================================================
  // Record groups
  // ===========================================================================

  // Up to four records of one slot size, the first at lane 0
  typedef struct packed {
    lane_t [WindowLanes-1:0] lane;
    logic [2:0]              records;
    logic                    eop;
  } group_t;

  typedef struct packed {
    part_t [GroupRecords-1:0] part;
    logic [2:0]               records;
    logic                     eop;
  } group_part_t;

  // Records of one group that fall in one scatter bank, in input order, or
  // one partition to drain
  typedef struct packed {
    lane_t [WindowLanes-1:0]  lane;
    part_t [GroupRecords-1:0] part;
    logic [2:0]               records;
    logic                     drain;
  } bank_entry_t;

  // ===========================================================================
  // Scatter state and staging flushes
  // ===========================================================================

  // The staging area of a partition is a ring of up to eight bursts. A burst
  // starts at a multiple of the burst size in the ring.
  typedef struct packed {
    line_t      line;    // memory line of the first staged line, counted from out_base
    ring_t      ring;    // ring line of the first staged line
    staged_t    staged;  // full lines waiting in staging
    logic [1:0] fill;    // lanes in the write-combining buffer
  } part_state_t;

  // A full line never stays in the buffer, so three lanes are kept
  typedef lane_t [2:0] wcb_t;

  typedef struct packed {
    part_t      part;
    ring_t      ring;        // ring line of the first line
    spm_line_t  slot;        // scratchpad line of the first line
    staged_t    lines;       // 1 to 16
    line_t      mem_line;
    logic [1:0] last_lanes;  // lanes of a partial final beat, 0 when it is full
    logic       wait_write;  // the last staged line may still be in the write register
  } flush_t;

  typedef struct packed {
    beat_t      data;
    lane_mask_t lane_mask;
    logic       last;
  } out_beat_t;

  typedef struct packed {
    lane_mask_t lane_mask;
    logic       last;
  } beat_meta_t;

endpackage
