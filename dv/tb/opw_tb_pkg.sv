// =============================================================================
// opw_tb_pkg.sv : Testbench DPI imports and packet helpers
// =============================================================================

package opw_tb_pkg;

  import opw_pkg::*;

  // ===========================================================================
  // Memory and host access
  // ===========================================================================

  import "DPI-C" function void tb_init(
    input int seed,
    input int rd_latency,
    input int wr_latency,
    input int stall,
    input int interleave_reads
  );
  import "DPI-C" function void tb_trace(input int on);
  import "DPI-C" function void tb_set_latency(
    input int rd_latency,
    input int wr_latency,
    input int stall
  );
  import "DPI-C" function int tb_latency(input int which);
  import "DPI-C" function longint tb_alloc(
    input int pasid,
    input longint bytes
  );
  import "DPI-C" function longint tb_pa(
    input int pasid,
    input longint va
  );
  import "DPI-C" function void tb_error_range(
    input int pasid,
    input longint va,
    input longint bytes
  );
  import "DPI-C" function void tb_write_error_range(
    input int pasid,
    input longint va,
    input longint bytes
  );
  import "DPI-C" function void tb_error_clear();
  import "DPI-C" function void tb_latency_range(
    input int pasid,
    input longint va,
    input longint bytes,
    input int rd_latency,
    input int wr_latency
  );
  import "DPI-C" function void tb_latency_clear();
  import "DPI-C" function void tb_host_write(
    input int pasid,
    input longint va,
    input longint data,
    input int bytes
  );
  import "DPI-C" function void tb_host_fill(
    input int pasid,
    input longint va,
    input longint bytes,
    input int value
  );
  import "DPI-C" function longint tb_host_read(
    input int pasid,
    input longint va,
    input int bytes
  );
  import "DPI-C" function longint tb_load_file(
    input int pasid,
    input longint va,
    input string path
  );

  // ===========================================================================
  // Queues and the reference model
  // ===========================================================================

  import "DPI-C" function void tb_queue_config(
    input int q,
    input longint base,
    input int size_log2,
    input int pasid,
    input longint rdidx_addr,
    input int rd_index
  );
  import "DPI-C" function void tb_queue_enable(
    input int q,
    input int enable
  );
  import "DPI-C" function void tb_write_packet(
    input int q,
    input int pasid,
    input longint slot_va,
    input int index,
    input bit [511:0] packet,
    input int write_header
  );
  import "DPI-C" function void tb_write_header(
    input int q,
    input int pasid,
    input longint slot_va,
    input int index,
    input int header
  );
  import "DPI-C" function void tb_doorbell(
    input int q,
    input int index
  );
  import "DPI-C" function void tb_abort(input int q);
  import "DPI-C" function void tb_model_step();
  import "DPI-C" function int tb_unlaunched(
    input int q,
    input int rd_index
  );
  import "DPI-C" function int tb_disabled(
    input int q,
    input int rd_index
  );
  import "DPI-C" function int tb_model_queue(
    input int q,
    input int what
  );
  import "DPI-C" function int tb_model_pending();
  import "DPI-C" function longint tb_model_log(
    input int i,
    input int what
  );
  import "DPI-C" function void tb_block_reset();
  import "DPI-C" function int tb_fail_job(
    input int q,
    input int index,
    input int status
  );

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  import "DPI-C" function void tb_watch(
    input int slot,
    input int pasid,
    input longint va,
    input longint bytes
  );
  import "DPI-C" function longint tb_watch_cycle(
    input int slot,
    input int write,
    input int last
  );
  import "DPI-C" function longint tb_watch_beats(
    input int slot,
    input int write
  );
  import "DPI-C" function int tb_errors();
  import "DPI-C" function int tb_completions();
  import "DPI-C" function longint tb_beats(input int write);
  import "DPI-C" function void tb_exclude(
    input int pasid,
    input longint va,
    input longint bytes
  );
  import "DPI-C" function int tb_final();
  import "DPI-C" function int tb_outstanding();
  import "DPI-C" function int tb_error_burst_count();
  import "DPI-C" function longint tb_error_burst_addr(input int i);
  import "DPI-C" function longint tb_ar_count(input int id);
  import "DPI-C" function longint tb_ar_span(
    input int id,
    input int which
  );
  import "DPI-C" function int tb_reads_in_flight(input int id);
  import "DPI-C" function int tb_reads_peak(input int id);
  import "DPI-C" function void tb_strict_reads(input int on);
  import "DPI-C" function void tb_filter_constants(
    input int pasid,
    input longint dst,
    input longint src,
    input int stride,
    input int count,
    input int kind,
    input int width,
    input int sorted
  );

  // ===========================================================================
  // Functional coverage events
  // ===========================================================================

  import "DPI-C" function void tb_cover_enable(input int on);
  import "DPI-C" function int tb_cover_next(output bit [1023:0] words);

  // ===========================================================================
  // AXI4 memory
  // ===========================================================================

  import "DPI-C" function void tb_axi_reset();
  import "DPI-C" function int tb_ready();
  import "DPI-C" function void tb_ar(
    input int id,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int user,
    input longint cycle
  );
  import "DPI-C" function int tb_r_next(
    input longint cycle,
    output int id,
    output bit [511:0] data,
    output int resp,
    output int last
  );
  import "DPI-C" function void tb_aw(
    input int id,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int user,
    input longint cycle
  );
  import "DPI-C" function void tb_w(
    input bit [511:0] data,
    input longint strb,
    input int last,
    input longint cycle
  );
  import "DPI-C" function int tb_b_next(
    input longint cycle,
    output int id,
    output int resp
  );
  import "DPI-C" function void tb_b_accept();

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCtrl = 16'h0004;
  localparam logic [15:0] RegStatus = 16'h0008;
  localparam logic [15:0] RegConfig = 16'h000C;
  localparam logic [15:0] RegIrqStatus = 16'h0010;
  localparam logic [15:0] RegIrqEnable = 16'h0014;
  localparam logic [15:0] RegFetchBackoff = 16'h0018;
  localparam logic [15:0] RegSignalPoll = 16'h001C;
  localparam logic [15:0] RegErrlogCount = 16'h0020;
  localparam logic [15:0] RegErrlogInfo = 16'h0024;
  localparam logic [15:0] RegErrlogIndex = 16'h0028;
  localparam logic [15:0] RegErrlogAddrLo = 16'h002C;
  localparam logic [15:0] RegErrlogAddrHi = 16'h0030;
  localparam logic [15:0] RegErrlogPop = 16'h0034;
  localparam logic [15:0] RegEccCorrected = 16'h0040;
  localparam logic [15:0] RegEccUncorrectable = 16'h0044;
  localparam logic [15:0] RegPerfDoorbells = 16'h0080;
  localparam logic [15:0] RegPerfLaunched = 16'h0084;
  localparam logic [15:0] RegPerfRetired = 16'h0088;
  localparam logic [15:0] RegPerfRdBeats = 16'h008C;
  localparam logic [15:0] RegPerfWrBeats = 16'h0090;
  localparam logic [15:0] RegPerfCyclesLo = 16'h0094;
  localparam logic [15:0] RegPerfCyclesHi = 16'h0098;
  localparam logic [15:0] RegQueueBase = 16'h1000;
  localparam logic [15:0] RegDoorbellBase = 16'h8000;

  localparam int unsigned QwBaseLo = 0;
  localparam int unsigned QwBaseHi = 1;
  localparam int unsigned QwSizeLog2 = 2;
  localparam int unsigned QwPasid = 3;
  localparam int unsigned QwRdidxLo = 4;
  localparam int unsigned QwRdidxHi = 5;
  localparam int unsigned QwCtrl = 6;
  localparam int unsigned QwStatus = 7;
  localparam int unsigned QwWrIndex = 8;
  localparam int unsigned QwRdIndex = 9;
  localparam int unsigned QwFetchIndex = 10;
  localparam int unsigned QwHeld = 11;

  localparam int unsigned IdValue = 32'h4F50_5701;

  // Status codes as the testbench counts them
  localparam int CodeOk = 0;
  localparam int CodeSuspended = 1;
  localparam int CodeInvalidDescriptor = 2;
  localparam int CodeMemoryError = 3;
  localparam int CodeScratchOverflow = 4;
  localparam int CodeEccError = 5;
  localparam int CodeAborted = 6;
  localparam int CodeMalformedPacket = 7;
  localparam int CodeBarrierFailed = 8;
  localparam int CodeQueueError = 9;
  localparam int CodeBadDoorbell = 10;

  // Filter operators and value kinds
  localparam int OpEq = 0;
  localparam int OpLt = 1;
  localparam int OpLe = 2;
  localparam int OpGt = 3;
  localparam int OpGe = 4;
  localparam int OpRange = 5;
  localparam int OpIn = 6;

  localparam int KindUnsigned = 0;
  localparam int KindSigned = 1;
  localparam int KindFloat32 = 2;
  localparam int KindFloat64 = 3;
  localparam int KindString = 4;

  function automatic logic [15:0] queue_reg(int q, int unsigned word);
    return RegQueueBase + 16'(64 * q) + 16'(4 * word);
  endfunction

  function automatic logic [15:0] doorbell_reg(int q);
    return RegDoorbellBase + 16'(256 * q);
  endfunction

  // ===========================================================================
  // Packets
  // ===========================================================================

  function automatic bit [15:0] header(pkt_type_e kind, bit barrier);
    return {7'd0, barrier, 8'(kind)};
  endfunction

  function automatic bit [511:0] command_packet(pkt_type_e kind, bit barrier, longint descriptor,
                                                longint output_base, longint output_size,
                                                longint continuation, longint completion);
    bit [511:0] packet = '0;
    packet[15:0]    = header(kind, barrier);
    packet[127:64]  = descriptor;
    packet[191:128] = output_base;
    packet[255:192] = output_size;
    packet[319:256] = continuation;
    packet[383:320] = completion;
    return packet;
  endfunction

  function automatic bit [511:0] barrier_packet(pkt_type_e kind, bit barrier, longint signal0,
                                                longint signal1, longint signal2, longint signal3,
                                                longint signal4, longint completion);
    bit [511:0] packet = '0;
    packet[15:0]    = header(kind, barrier);
    packet[127:64]  = signal0;
    packet[191:128] = signal1;
    packet[255:192] = signal2;
    packet[319:256] = signal3;
    packet[383:320] = signal4;
    packet[447:384] = completion;
    return packet;
  endfunction

  // ===========================================================================
  // Tables and key definitions
  // ===========================================================================

  typedef struct {
    int     kind;
    int     width;
    int     stride;
    bit     has_nulls;
    longint base;
    longint nulls;
  } column_t;

  typedef struct {
    longint  rows;
    longint  rowid_list;
    int      num_columns;
    column_t column[8];
  } table_t;

  typedef struct {
    int column;
    int kind;
    int width;
    bit descending;
    bit nulls_last;
    int probe_column;
  } key_t;

  // Regions of one command packet
  typedef struct {
    longint descriptor;
    longint output_base;
    longint output_size;
    longint scratch;
    longint continuation;
    longint completion;
  } job_t;

endpackage
