// =============================================================================
// opw_pkg.sv : Opuwo-DBA configuration, formats and unit interfaces
// =============================================================================

package opw_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned NumQueues;         // ring queues
    int unsigned NumJobs;           // job-table entries
    int unsigned SpmBankLines;      // 64-byte lines per scratchpad bank
    int unsigned RdOutstanding;     // read bursts on the port
    int unsigned RdRobBeats;        // reorder buffer beats
    int unsigned RdFetchPool;       // packet fetches in flight
    int unsigned RdScanCap;         // bursts held by the scan engine
    int unsigned RdRefillCap;       // bursts held by one merge refill client
    int unsigned WrOutstanding;     // write bursts on the port
    int unsigned ErrLogDepth;       // error log entries
    int unsigned MergeLeaves;       // leaves per merge tree
    int unsigned SignalPollCycles;  // default barrier poll interval
    int unsigned FetchBackoff;      // default INVALID-header back-off
  } opw_cfg_t;

  localparam opw_cfg_t OpwDefaultCfg = '{
      NumQueues: 64,
      NumJobs: 16,
      SpmBankLines: 2048,
      RdOutstanding: 64,
      RdRobBeats: 1024,
      RdFetchPool: 16,
      RdScanCap: 20,
      RdRefillCap: 20,
      WrOutstanding: 32,
      ErrLogDepth: 16,
      MergeLeaves: 32,
      SignalPollCycles: 256,
      FetchBackoff: 64
  };

  // Layout build: scratchpad reduced to 256 KiB
  localparam opw_cfg_t OpwLayoutCfg = '{
      NumQueues: 64,
      NumJobs: 16,
      SpmBankLines: 256,
      RdOutstanding: 64,
      RdRobBeats: 1024,
      RdFetchPool: 16,
      RdScanCap: 20,
      RdRefillCap: 20,
      WrOutstanding: 32,
      ErrLogDepth: 16,
      MergeLeaves: 32,
      SignalPollCycles: 256,
      FetchBackoff: 64
  };

  // ===========================================================================
  // Fixed widths
  // ===========================================================================

  localparam int unsigned AxiAddrWidth = 64;
  localparam int unsigned AxiDataWidth = 512;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 6;
  localparam int unsigned PasidWidth = 20;
  localparam int unsigned AxilAddrWidth = 16;
  localparam int unsigned AxilDataWidth = 32;
  localparam int unsigned AxilStrbWidth = AxilDataWidth / 8;

  // Flops between the block reset synchronizer and the flops of a layout unit
  localparam int unsigned RstPipeStages = 2;

  localparam int unsigned BeatBytes = 64;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned RdChainBursts = 21;  // chain bursts in flight on read ID 3
  localparam int unsigned PageBytes = 4096;

  localparam int unsigned MaxQueues = 64;
  localparam int unsigned QueueIdWidth = 6;
  localparam int unsigned MaxJobs = 16;
  localparam int unsigned JobIdWidth = 4;
  localparam int unsigned IndexWidth = 32;

  localparam int unsigned SpmBanks = 16;
  localparam int unsigned SpmBankWidth = 4;
  localparam int unsigned SpmLineWidth = 15;  // 32 Ki lines at full size
  localparam int unsigned SpmWords = 16;  // 32-bit words a line
  localparam int unsigned SpmEccWidth = 7;
  localparam int unsigned SpmSegments = 32;
  localparam int unsigned SpmSegLines = 1024;

  localparam int unsigned MaxColumns = 8;
  localparam int unsigned ColIdWidth = 4;  // column 8 carries gathered row IDs
  localparam int unsigned MaxKeyCols = 4;
  localparam int unsigned MaxKeyBytes = 68;  // 64 value bytes and 4 null bytes
  localparam int unsigned MaxSlotBytes = 80;
  localparam int unsigned LaneBytes = 16;
  localparam int unsigned LanesPerBeat = 4;
  localparam int unsigned MaxPredicates = 8;
  localparam int unsigned MaxMergeWays = 32;

  typedef logic [AxiAddrWidth-1:0] addr_t;
  typedef logic [AxiDataWidth-1:0] beat_t;
  typedef logic [39:0] leaf_pos_t;  // records of one merge run
  typedef leaf_pos_t [MaxMergeWays-1:0] tree_pos_t;  // every run of one merge tree
  typedef logic [5:0] merge_ways_t;
  typedef logic [AxiStrbWidth-1:0] strb_t;
  typedef logic [AxiIdWidth-1:0] axi_id_t;
  typedef logic [PasidWidth-1:0] pasid_t;
  typedef logic [QueueIdWidth-1:0] queue_id_t;
  typedef logic [JobIdWidth-1:0] job_id_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [SpmLineWidth-1:0] spm_line_t;
  typedef logic [MaxJobs-1:0] job_mask_t;

  // ===========================================================================
  // AXI4 and AXI4-Lite channels
  // ===========================================================================

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize64B = 3'd6;

  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExokay = 2'b01,
    AxiRespSlverr = 2'b10,
    AxiRespDecerr = 2'b11
  } axi_resp_e;

  typedef struct packed {
    axi_id_t    id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    pasid_t     user;
  } axi_ax_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic  last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t    id;
    beat_t      data;
    logic [1:0] resp;
    logic       last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  // ===========================================================================
  // Status codes and enumerations
  // ===========================================================================

  typedef enum logic [7:0] {
    PktInvalid    = 8'd0,
    PktSort       = 8'd1,
    PktPartition  = 8'd2,
    PktJoin       = 8'd3,
    PktResume     = 8'd4,
    PktBarrierAnd = 8'd5,
    PktBarrierOr  = 8'd6
  } pkt_type_e;

  typedef enum logic [15:0] {
    StatusOk                = 16'd0,
    StatusSuspended         = 16'd1,
    StatusInvalidDescriptor = 16'd2,
    StatusMemoryError       = 16'd3,
    StatusScratchOverflow   = 16'd4,
    StatusEccError          = 16'd5,
    StatusAborted           = 16'd6,
    StatusMalformedPacket   = 16'd7,
    StatusBarrierFailed     = 16'd8,
    StatusQueueError        = 16'd9,
    StatusBadDoorbell       = 16'd10
  } status_e;

  typedef enum logic [1:0] {
    QueueDisabled = 2'd0,
    QueueActive   = 2'd1,
    QueueError    = 2'd2
  } queue_state_e;

  typedef enum logic [7:0] {
    JoinInner = 8'd0,
    JoinLeft  = 8'd1,
    JoinRight = 8'd2,
    JoinSemi  = 8'd3,
    JoinAnti  = 8'd4
  } join_type_e;

  typedef enum logic [7:0] {
    KeyUint    = 8'd0,
    KeySint    = 8'd1,
    KeyFloat32 = 8'd2,
    KeyFloat64 = 8'd3,
    KeyString  = 8'd4
  } key_type_e;

  // ===========================================================================
  // Memory formats (byte 0 is the least significant byte of a beat)
  // ===========================================================================

  // Packet header, 16 bits at byte 0 of a slot
  typedef struct packed {
    logic [2:0] reserved;
    logic [1:0] release_scope;
    logic [1:0] acquire_scope;
    logic       barrier;
    pkt_type_e  kind;
  } pkt_header_t;

  // Command packet: SORT, PARTITION, JOIN and RESUME
  typedef struct packed {
    logic [127:0] reserved_48;
    addr_t        completion_addr;    // byte 40
    addr_t        continuation_addr;  // byte 32
    logic [63:0]  output_size;        // byte 24
    addr_t        output_base;        // byte 16
    addr_t        descriptor_addr;    // byte 8
    logic [47:0]  reserved_2;
    pkt_header_t  header;             // byte 0
  } cmd_packet_t;

  // Barrier packet: BARRIER_AND and BARRIER_OR
  typedef struct packed {
    logic [63:0] reserved_56;
    addr_t       completion_addr;  // byte 48
    addr_t [4:0] signal_addr;      // byte 8, signal 0 first
    logic [47:0] reserved_2;
    pkt_header_t header;
  } barrier_packet_t;

  // Completion record, one aligned beat
  typedef struct packed {
    logic [127:0] reserved_48;
    addr_t        continuation_addr;  // byte 40, 0 when none was written
    logic [63:0]  required_bytes;     // byte 32
    logic [63:0]  bytes_written;      // byte 24
    logic [63:0]  rows_written;       // byte 16
    index_t       packet_index;       // byte 12
    logic [15:0]  queue_id;           // byte 10
    status_e      status;             // byte 8
    logic [63:0]  signal;             // byte 0
  } completion_t;

  // Key definition entry, 8 bytes
  typedef struct packed {
    logic [23:0] reserved;
    logic [7:0]  probe_column;    // column of table 1 for a join
    logic [5:0]  flags_reserved;
    logic        nulls_last;
    logic        descending;
    logic [7:0]  width;           // value bytes, 1 to 64
    key_type_e   kind;
    logic [7:0]  column;          // column of table 0
  } key_def_t;

  // Descriptor beat 0: job
  typedef struct packed {
    key_def_t [3:0] key;             // byte 32
    addr_t          filter_addr;     // byte 24, 0 for no filter
    logic [63:0]    scratch_size;    // byte 16
    addr_t          scratch_base;    // byte 8
    logic [7:0]     reserved_7;
    logic [7:0]     filter_tree;     // byte 6
    logic [7:0]     num_predicates;  // byte 5
    logic [7:0]     num_keys;        // byte 4
    logic [7:0]     partition_mode;  // byte 3, 0 radix, 1 hash
    logic [7:0]     partition_bits;  // byte 2
    join_type_e     join_type;       // byte 1
    pkt_type_e      op;              // byte 0
  } desc_job_t;

  // Column shape inside a table header, 4 bytes
  typedef struct packed {
    logic [6:0]  flags_reserved;
    logic        has_nulls;
    logic [7:0]  width;
    logic [15:0] stride;
  } col_shape_t;

  // Descriptor beats 1 and 4: table header
  typedef struct packed {
    col_shape_t [7:0] shape;        // byte 32
    logic [119:0]     reserved_17;
    logic [7:0]       num_columns;  // byte 16
    addr_t            rowid_list;   // byte 8, 0 for a scan
    logic [63:0]      row_count;    // byte 0
  } desc_table_t;

  // Descriptor beats 2-3 and 5-6: four column addresses a beat
  typedef struct packed {
    addr_t null_bitmap;
    addr_t base;
  } col_addr_t;

  typedef struct packed {col_addr_t [3:0] col;} desc_cols_t;

  localparam int unsigned DescBeats = 8;

  // ===========================================================================
  // Records
  // ===========================================================================

  // A record stream carries 16-byte lanes densely. A record of S bytes takes
  // S/16 consecutive lanes: key bytes from lane byte 0 (most significant
  // first), zero padding, then the row ID in the last 8 bytes, little-endian.
  typedef struct packed {
    beat_t      data;
    logic [2:0] lanes;  // valid lanes from lane 0, 0 only with eop
    logic       eos;    // last beat of a sorted set
    logic       eop;    // last beat of the pass
  } slot_beat_t;

  typedef struct packed {
    logic [7:0] key_bytes;   // normalized key length, 4 to 68
    logic [7:0] slot_bytes;  // 16 to 80 in steps of 16
  } rec_shape_t;

  // ===========================================================================
  // Register access and doorbells (opw_csr to opw_cmdq)
  // ===========================================================================

  typedef struct packed {
    queue_id_t queue_id;
    index_t    index;
  } doorbell_t;

  typedef struct packed {
    logic        write;
    queue_id_t   queue_id;
    logic [3:0]  word;      // 32-bit word of the queue context
    logic [31:0] wdata;
  } qreg_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        error;  // write refused
  } qreg_rsp_t;

  typedef struct packed {
    queue_id_t queue_id;
    index_t    packet_index;
    status_e   code;
    addr_t     addr;
  } err_event_t;

  // ===========================================================================
  // Read DMA clients
  // ===========================================================================

  // Control clients: cmdq fetch, cmdq signal, sched
  typedef struct packed {
    addr_t                   addr;   // 64-byte aligned
    logic [4:0]              beats;  // 1 to 16, within one 4 KiB page
    pasid_t                  pasid;
    job_id_t                 job;
    logic [QueueIdWidth-1:0] tag;
  } rd_ctrl_req_t;

  typedef struct packed {
    beat_t                   data;
    logic [QueueIdWidth-1:0] tag;
    logic                    last;
    logic                    error;
  } rd_ctrl_rsp_t;

  // Bulk clients: merge refill and chain reader
  typedef struct packed {
    addr_t       addr;   // 64-byte aligned
    logic [15:0] beats;  // split into bursts by opw_rd
    pasid_t      pasid;
    job_id_t     job;
  } rd_bulk_req_t;

  typedef struct packed {
    beat_t   data;
    job_id_t job;
    logic    last;   // last beat of the request
    logic    error;
  } rd_bulk_rsp_t;

  typedef enum logic [1:0] {
    ScanColumns = 2'd0,  // strided column scan
    ScanGather  = 2'd1,  // row-ID list, then columns by row
    ScanRecords = 2'd2   // slot-format record scan
  } scan_mode_e;

  typedef struct packed {
    addr_t       base;
    addr_t       null_bitmap;  // 0 when the column has no nulls
    logic [15:0] stride;
    logic [7:0]  width;
  } scan_col_t;

  typedef struct packed {
    job_id_t                    job;
    pasid_t                     pasid;
    scan_mode_e                 mode;
    logic [63:0]                row_start;
    logic [63:0]                row_count;
    addr_t                      rowid_list;
    logic [3:0]                 num_columns;
    scan_col_t [MaxColumns-1:0] col;
    logic [7:0]                 slot_bytes;   // record scans
  } scan_cmd_t;

  // Column beat: up to 64 bytes of one column's values packed densely
  // (value i of the beat at byte i*width), with one null flag a value.
  // A tile is up to 64 rows; all columns of a tile are sent before the next.
  typedef struct packed {
    job_id_t               job;
    logic [ColIdWidth-1:0] column;
    beat_t                 data;
    logic [63:0]           nulls;
    logic [6:0]            count;      // values in this beat, 1 to 64
    logic [63:0]           row;        // row number of the first value
    logic                  tile_last;  // last beat of this column in the tile
    logic                  scan_last;  // last beat of the scan
    logic                  error;
  } col_beat_t;

  // ===========================================================================
  // Write DMA clients
  // ===========================================================================

  typedef struct packed {
    addr_t                   addr;       // 64-byte aligned
    beat_t                   data;
    strb_t                   strb;
    pasid_t                  pasid;
    job_id_t                 job;
    logic                    job_write;  // counted as a write of the job
    logic [QueueIdWidth-1:0] tag;
  } wr_ctrl_req_t;

  typedef struct packed {
    logic [QueueIdWidth-1:0] tag;
    logic                    error;
  } wr_ctrl_rsp_t;

  // cmdq, sched and chain writer, with the writes each may have unanswered
  localparam int unsigned WrCtrlClients = 3;
  localparam int unsigned WrCtrlOwed    = 4;
  localparam int unsigned WrChainOwed   = 16;  // bursts of up to 16 lines
  localparam int unsigned WrChainLines  = (WrChainOwed + 1) * MaxBurstBeats;  // lines unanswered

  // Issued control write awaiting its B response
  typedef struct packed {
    logic [QueueIdWidth-1:0] tag;
    job_id_t                 job;
    logic                    job_write;
  } wr_ctrl_meta_t;

  typedef enum logic [1:0] {
    StreamMerge0 = 2'd0,
    StreamMerge1 = 2'd1,
    StreamJoin   = 2'd2,
    StreamPart   = 2'd3
  } stream_id_e;

  localparam int unsigned NumStreams = 4;

  typedef struct packed {
    job_id_t     job;
    pasid_t      pasid;
    addr_t       base;
    logic [63:0] limit_bytes;   // region size from base
    logic        compact;       // drop key padding (output format)
    rec_shape_t  shape;
    logic [7:0]  out_bytes;     // bytes emitted a record when compact
    logic [63:0] skip_records;  // records dropped first (resume)
  } stream_cfg_t;

  typedef struct packed {
    logic [63:0] rows;
    logic [63:0] bytes;
    logic        full;   // next record did not fit
    logic        done;   // eop written and acknowledged
    logic        error;
  } stream_status_t;

  typedef struct packed {
    job_id_t     job;
    pasid_t      pasid;
    addr_t       addr;
    completion_t record;
  } cmpl_req_t;

  typedef struct packed {
    job_id_t job;
    logic    error;
  } cmpl_rsp_t;

  // ===========================================================================
  // Command queue and scheduler
  // ===========================================================================

  typedef struct packed {
    queue_id_t   queue_id;
    index_t      packet_index;
    pasid_t      pasid;
    pkt_header_t header;
    cmd_packet_t packet;
  } launch_t;

  typedef struct packed {
    queue_id_t queue_id;
    queue_id_t origin_queue;  // queue of the suspended packet for RESUME
    logic      resume;
    index_t    packet_index;
    job_id_t   job;
    status_e   status;        // outcome of the job, also in its completion record
    addr_t     err_addr;      // logged address of a job error
    logic      cmpl_error;    // error response on the completion record write
    addr_t     cmpl_addr;     // logged address of that error
  } retire_t;

  typedef struct packed {
    job_id_t job;
    status_e code;
    addr_t   addr;
  } job_err_t;

  // ===========================================================================
  // Engines
  // ===========================================================================

  typedef struct packed {
    logic [7:0] column;
    key_type_e  kind;
    logic [7:0] width;
    logic       nullable;
    logic       descending;
    logic       nulls_last;
  } norm_key_t;

  typedef struct packed {
    job_id_t                    job;
    logic [2:0]                 num_keys;
    norm_key_t [MaxKeyCols-1:0] key;
    rec_shape_t                 shape;
    logic [63:0]                row_count;
  } norm_cmd_t;

  typedef struct packed {
    job_id_t     job;
    rec_shape_t  shape;
    logic [63:0] row_count;
    logic [31:0] run_records;  // records a run
    spm_line_t   group_base;   // two halves, each 32 groups of 32
    logic [15:0] group_lines;  // lines per group area
  } bsort_cmd_t;

  typedef enum logic [1:0] {
    MergeFromSpm    = 2'd0,  // run generation
    MergeFromMemory = 2'd1   // merge pass through the staging pool
  } merge_src_e;

  typedef enum logic [1:0] {
    MergeToSpm    = 2'd0,
    MergeToStream = 2'd1
  } merge_dst_e;

  typedef struct packed {
    job_id_t     job;
    pasid_t      pasid;
    merge_src_e  src;
    merge_dst_e  dst;
    rec_shape_t  shape;
    logic [5:0]  ways;         // leaves used by one set, 1 to 32
    logic [15:0] sets;         // merge sets in this pass
    logic [15:0] set_records;  // records a leaf run holds, from spm
    spm_line_t   in_base;      // input area (two halves)
    logic [15:0] in_lines;     // lines per input half
    spm_line_t   out_base;     // output area (two halves)
    logic [15:0] out_lines;    // lines per output half
    spm_line_t   pool_base;    // staging pool for a merge pass
    logic        positions;    // count run positions (last merge pass)
    logic [63:0] limit_bytes;  // output region of that pass
    logic [7:0]  rec_bytes;    // bytes a record takes in the region
    logic [63:0] skip;         // records the writer drops first
  } merge_cmd_t;

  // One leaf of a merge pass: a run in memory
  typedef struct packed {
    logic [4:0]  leaf;
    addr_t       addr;
    logic [63:0] records;
    logic [63:0] skip;     // records already emitted (resume)
  } merge_leaf_t;

  typedef struct packed {
    job_id_t job;
    status_e status;
  } engine_done_t;

  // ===========================================================================
  // Record path behind the normalizer
  // ===========================================================================

  // Engine that takes the records of a scan-fed pass
  typedef enum logic [1:0] {
    RecToBsort = 2'd0,
    RecToPart  = 2'd1,
    RecToHjoin = 2'd2
  } rec_dest_e;

  // Filter: one command per scan-fed pass. With num_predicates of 0 the
  // filter passes every row and reads no program.
  typedef struct packed {
    logic [7:0] width;
    logic       basic_ok;  // stride >= width, null bitmap present when needed
    logic       aligned;   // base and stride are multiples of the width
  } filt_col_t;

  typedef struct packed {
    job_id_t                         job;
    pasid_t                          pasid;
    addr_t                           program_addr;    // filter_addr
    logic [3:0]                      num_predicates;  // 0 to 8
    logic [7:0]                      tree;            // filter_tree
    logic                            is_join;         // table flag 1 allowed
    logic                            table_sel;       // table scanned by this pass
    logic                            check_only;      // load and check, no rows
    logic [7:0]                      slot_bytes;      // record slot of the pass, 16 to 80
    logic [1:0][3:0]                 num_columns;
    filt_col_t [1:0][MaxColumns-1:0] col;
  } filt_cmd_t;

  // Partitioner: histogram pass, then scatter pass of the same job
  typedef struct packed {
    job_id_t               job;
    pasid_t                pasid;
    logic                  scatter;     // 0 histogram, 1 scatter and header
    logic                  hash;        // 1 hash, 0 radix
    logic [3:0]            bits;        // p, 0 to 10
    logic [5:0]            hash_skip;   // hash bits used by earlier levels
    rec_shape_t            shape;
    addr_t                 out_base;    // region of the header and partitions
    spm_line_t             area_base;   // staging area
    logic [SpmLineWidth:0] area_lines;
  } part_cmd_t;

  typedef struct packed {
    job_id_t     job;
    status_e     status;
    logic [63:0] records;         // records counted or written
    logic [63:0] required_bytes;  // header and partitions, section 11.2
  } part_done_t;

  // Hash join: build, probe and the unmatched-build pass of a right outer join
  typedef enum logic [1:0] {
    HjoinBuild     = 2'd0,
    HjoinProbe     = 2'd1,
    HjoinUnmatched = 2'd2
  } hjoin_phase_e;

  typedef struct packed {
    job_id_t                    job;
    pasid_t                     pasid;
    hjoin_phase_e               phase;
    join_type_e                 join_type;
    rec_shape_t                 shape;
    logic [63:0]                build_rows;   // build rows before filtering
    spm_line_t                  area_base;    // job's scratchpad allocation
    logic [SpmLineWidth:0]      area_lines;
    addr_t                      chain_base;   // chains in the scratch region
    logic [63:0]                chain_bytes;
    logic [MaxKeyCols-1:0]      null_valid;   // key column i carries a null byte
    logic [MaxKeyCols-1:0][6:0] null_pos;     // its byte offset in the key
    logic [MaxKeyCols-1:0]      null_last;    // nulls last, so 0x01 marks a null
  } hjoin_cmd_t;

  // ===========================================================================
  // Burst write client (partition flushes and headers)
  // ===========================================================================

  typedef struct packed {
    addr_t      addr;   // 64-byte aligned, burst within one 4 KiB page
    logic [4:0] beats;  // 1 to 16
    pasid_t     pasid;
    job_id_t    job;
  } wr_burst_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic  last;
  } wr_beat_t;

  // Set tokens between run-generation engines
  typedef struct packed {
    logic [15:0] records;    // records in the area half
    logic        run_last;   // last set of a run
    logic        pass_last;  // last set of the pass
  } set_token_t;

  // ===========================================================================
  // Scratchpad ports
  // ===========================================================================

  typedef enum int unsigned {
    SpmBsortW  = 0,
    SpmMerge0R = 1,
    SpmMerge0W = 2,
    SpmMerge1R = 3,
    SpmMerge1W = 4,
    SpmPartR   = 5,
    SpmPartW   = 6,
    SpmHjoinW  = 7,
    SpmHjoinR0 = 8   // eight read ports, 8 to 15
  } spm_port_e;

  localparam int unsigned NumSpmPorts = 16;

  typedef struct packed {
    logic      write;
    spm_line_t line;
    beat_t     wdata;
    job_id_t   job;
  } spm_req_t;

  typedef struct packed {
    beat_t rdata;
    logic  corrected;
    logic  uncorrectable;
  } spm_rsp_t;

  // Bank slice interface
  localparam int unsigned SpmRowWidth = SpmLineWidth - SpmBankWidth;
  localparam int unsigned SpmPortWidth = 4;
  localparam int unsigned SpmWriteCount = 5;

  // Every port either only writes or only reads
  localparam logic [NumSpmPorts-1:0] SpmWritePorts = NumSpmPorts'(
      (1 << SpmBsortW) | (1 << SpmMerge0W) | (1 << SpmMerge1W) | (1 << SpmPartW) |
      (1 << SpmHjoinW));

  typedef logic [SpmRowWidth-1:0] spm_row_t;
  typedef logic [SpmPortWidth-1:0] spm_port_t;

  typedef struct packed {
    logic      write;
    spm_row_t  row;
    spm_port_t port;
    job_id_t   job;
    beat_t     wdata;
  } spm_bank_req_t;

  typedef struct packed {
    spm_row_t  row;
    spm_port_t port;
    job_id_t   job;
    spm_rsp_t  rsp;
  } spm_bank_rsp_t;

  // Position of a write port among the write ports
  function automatic int unsigned spm_write_slot(int unsigned port);
    int unsigned slot = 0;
    for (int unsigned p = 0; p < port; p++) begin
      if (SpmWritePorts[p]) slot++;
    end
    return slot;
  endfunction

  // ===========================================================================
  // Counters
  // ===========================================================================

  // A job and a barrier can retire in the same cycle
  typedef struct packed {
    logic       launched;
    logic [1:0] retired;
    logic       rd_beat;
    logic       wr_beat;
    logic       doorbell;
  } perf_event_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Round-robin pick among eight requesters, first above the last grant
  function automatic logic [2:0] pick_rr8(input logic [7:0] req, input logic [2:0] last);
    logic found;
    pick_rr8 = '0;
    found = 1'b0;
    for (int i = 0; i < 8; i++) begin
      if (!found && req[i] && (3'(i) > last)) begin
        pick_rr8 = 3'(i);
        found = 1'b1;
      end
    end
    for (int i = 0; i < 8; i++) begin
      if (!found && req[i]) begin
        pick_rr8 = 3'(i);
        found = 1'b1;
      end
    end
  endfunction

  function automatic logic [63:0] signal_value(status_e status);
    case (status)
      StatusOk:        return 64'd0;
      StatusSuspended: return 64'd2;
      default:         return -{48'd0, status};
    endcase
  endfunction

endpackage
