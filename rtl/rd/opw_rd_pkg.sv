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
  localparam int unsigned RdRspDepth = 3;
  localparam int unsigned RdCtrlRspDepth = 2;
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

endpackage
