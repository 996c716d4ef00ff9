// =============================================================================
// opw_rd_pkg.sv : Read DMA internal types and sizes
// =============================================================================

package opw_rd_pkg;
  import opw_pkg::*;

  // ===========================================================================
  // Read IDs and reorder slots
  // ===========================================================================

  localparam int unsigned RdSlotBeats = MaxBurstBeats;
  localparam int unsigned RdNumSlots = 1 << AxiIdWidth;
  localparam int unsigned RdBeatAddrWidth = AxiAddrWidth - 6;
  localparam int unsigned RdCountWidth = $clog2(RdNumSlots + 1);

  // Control IDs own a slot each, used as a ring. Bulk IDs map one to one on
  // the remaining slots, so a bulk ID is reused only once its slot is empty.
  localparam int unsigned RdNumCtrl = 4;
  localparam int unsigned RdCtrlBursts = 4;
  localparam int unsigned RdIdChain = 3;

  // Bursts kept for each control ID (fetch, signal, job control, chain).
  // Bursts past these come out of the shared pool. Signal reads have their
  // own two, so they never take the two that keep a packet fetch moving.
  localparam int unsigned RdFetchKeep = 2;
  localparam int unsigned RdSignalKeep = 2;
  localparam int unsigned RdSchedKeep = 1;
  localparam int unsigned RdChainKeep = 1;
  localparam int unsigned RdCtrlKeep = RdFetchKeep + RdSignalKeep + RdSchedKeep + RdChainKeep;

  // A gather may hold this many bursts while no merge refill asks for one
  localparam int unsigned RdGatherCap = 56;

  // Chain bursts (RdChainBursts) share read ID 3 in request order and skip
  // the reorder buffer
  localparam int unsigned RdChainRspDepth = 8;

  // Bulk issue sources
  localparam int unsigned RdNumBulk = 4;
  localparam int unsigned RdBulkScan = 0;
  localparam int unsigned RdBulkRefill0 = 1;
  localparam int unsigned RdBulkList = 3;
  localparam int unsigned RdScanStreams = MaxColumns + 1;

  // Read-out clients of the reorder buffer
  localparam int unsigned RdNumRsp = 7;
  localparam int unsigned RdNumRc = 8;
  localparam int unsigned RdRcScan = 6;
  localparam int unsigned RdRcList = 7;
  localparam int unsigned RdRspDepth = 4;
  localparam int unsigned RdCtrlRspDepth = 3;
  localparam int unsigned RdRspCountWidth = $clog2(RdRspDepth + 1);

  // ===========================================================================
  // Burst and read metadata
  // ===========================================================================

  typedef struct packed {
    pasid_t  pasid;
    job_id_t job;
  } rd_bulk_meta_t;

  typedef struct packed {
    logic [RdBeatAddrWidth-1:0] beat_addr;
    logic [4:0]                 beats;
    logic [QueueIdWidth-1:0]    tag;
    job_id_t                    job;
    logic                       last;
  } rd_ctrl_meta_t;

  typedef struct packed {
    addr_t                   addr;
    logic [4:0]              beats;
    pasid_t                  pasid;
    job_id_t                 job;
    logic [QueueIdWidth-1:0] tag;
    logic                    last;
  } rd_issue_t;

  typedef struct packed {
    logic [2:0]                 client;
    logic [QueueIdWidth-1:0]    tag;
    job_id_t                    job;
    logic                       last;
    logic [RdBeatAddrWidth-1:0] beat_addr;
  } rd_read_meta_t;

  // ===========================================================================
  // Scan chunks, segments and column tiles
  // ===========================================================================

  localparam int unsigned RdPopWidth = 17;
  localparam int unsigned RdSegCountWidth = 48;

  typedef struct packed {
    logic [1:0]            kind;
    logic [5:0]            offset;
    logic [6:0]            len;
    logic                  span2;
    logic [5:0]            pos;
    logic [RdPopWidth-1:0] pop;
    logic                  emit;
    logic [2:0]            bitsel;
    logic [5:0]            index;
    logic [6:0]            count;
    logic                  clear;
    logic                  nulls;
    logic [ColIdWidth-1:0] column;
    logic [63:0]           row;        // tile row, the value index is added at extraction
    logic                  tile_last;
    logic                  scan_last;
  } rd_chunk_t;

  typedef struct packed {
    addr_t                      addr;
    logic [RdSegCountWidth-1:0] beats;
  } rd_segment_t;

  typedef struct packed {
    logic [2:0]  column;
    logic [63:0] start;
    logic [6:0]  n;
    logic [63:0] tile_row;
    logic [57:0] seg_last;
    logic [63:0] tile_next;
    logic        nulls;
    logic [5:0]  nb_offset;
    logic        mask_span2;
    logic        last_tile;
    logic        last_col;
    logic [7:0]  width;
    logic [15:0] stride;
    logic        dense;
    logic [6:0]  vpb;
    logic [6:0]  full;
  } rd_desc_t;

  // Read item: a range of beats, or the beat a column stream must be read through
  typedef struct packed {
    logic                       column_item;
    logic [2:0]                 column;
    logic [57:0]                beat;
    logic [RdSegCountWidth-1:0] count;
  } rd_item_t;

  typedef struct packed {
    logic [3:0]            stream;
    logic [RdPopWidth-1:0] beats;
    logic                  keep;
  } rd_plan_t;

  // Values of a width in one 64-byte beat, and the bytes they fill. Both are
  // constant tables and map to small ROMs.
  function automatic logic [6:0] values_per_beat(input logic [7:0] width);
    values_per_beat = 7'd1;
    for (int w = 1; w <= 64; w++) begin
      if (width == 8'(w)) values_per_beat = 7'(64 / w);
    end
  endfunction

  function automatic logic [6:0] full_bytes(input logic [7:0] width);
    full_bytes = 7'd64;
    for (int w = 1; w <= 64; w++) begin
      if (width == 8'(w)) full_bytes = 7'((64 / w) * w);
    end
  endfunction

endpackage
