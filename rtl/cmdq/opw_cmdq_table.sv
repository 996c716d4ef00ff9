// =============================================================================
// opw_cmdq_table.sv : Queue contexts, doorbell check and queue state
// =============================================================================

module opw_cmdq_table
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg,
    localparam int unsigned NumQueues = Cfg.NumQueues,
    localparam int unsigned CountWidth = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // doorbells and queue context words
    input  doorbell_t doorbell_i,
    input  logic      doorbell_valid_i,
    output logic      doorbell_ready_o,
    output logic      doorbell_taken_o,
    input  qreg_req_t qreg_req_i,
    input  logic      qreg_req_valid_i,
    output logic      qreg_req_ready_o,
    output qreg_rsp_t qreg_rsp_o,
    output logic      qreg_rsp_valid_o,

    // error log entries raised here
    output err_event_t err_event_o,
    output logic       err_event_valid_o,
    input  logic       err_event_ready_i,

    // table contents
    output queue_state_e [NumQueues-1:0] state_o,
    output logic         [NumQueues-1:0] ahead_o,
    output logic         [NumQueues-1:0] in_flight_o,
    output logic         [NumQueues-1:0] held_packet_o,
    output logic         [NumQueues-1:0] launching_o,
    output logic         [NumQueues-1:0] barrier_wait_o,
    output logic         [NumQueues-1:0] backoff_o,
    output logic         [NumQueues-1:0] read_dirty_o,
    output logic         [NumQueues-1:0] hold_ok_o,
    output logic         [NumQueues-1:0] held_barrier_o,
    output logic         [NumQueues-1:0] disable_pending_o,
    output logic         [NumQueues-1:0] aborted_o,
    output logic         [NumQueues-1:0] busy_o,

    // context of the fetch address stage, one cycle after the read
    input  queue_id_t       fetch_ctx_queue_i,
    input  logic            fetch_ctx_read_i,
    output addr_t           fetch_base_o,
    output logic      [4:0] fetch_size_log2_o,
    output pasid_t          fetch_pasid_o,

    // context of the read-index write-back, one cycle after a granted read
    input  queue_id_t                    writeback_ctx_queue_i,
    input  logic                         writeback_ctx_read_i,
    output logic                         writeback_ctx_grant_o,
    output logic      [AxiAddrWidth-1:2] writeback_addr_o,
    output pasid_t                       writeback_pasid_o,
    output index_t                       writeback_index_o,

    // fetch events
    input  queue_id_t fetch_issue_queue_i,
    input  logic      fetch_issue_valid_i,
    output index_t    fetch_issue_index_o,
    input  queue_id_t fetch_done_queue_i,
    input  logic      fetch_done_valid_i,
    input  logic      fetch_done_owned_i,
    input  logic      fetch_done_invalid_i,
    input  logic      fetch_done_barrier_bit_i,
    input  logic      fetch_done_barrier_packet_i,
    input  queue_id_t backoff_done_queue_i,
    input  logic      backoff_done_valid_i,

    // launch events
    input queue_id_t launch_pick_queue_i,
    input logic      launch_pick_valid_i,
    input queue_id_t launch_done_queue_i,
    input logic      launch_done_valid_i,
    input logic      launch_done_barrier_i,
    input index_t    launch_done_index_i,
    input queue_id_t barrier_end_queue_i,
    input logic      barrier_end_valid_i,

    // release events, the index is read for any queue given
    input  queue_id_t header_ack_queue_i,
    input  logic      header_ack_valid_i,
    input  logic      header_ack_ok_i,
    output index_t    header_ack_index_o,
    input  queue_id_t read_issue_queue_i,
    input  logic      read_issue_valid_i,
    input  queue_id_t read_ack_queue_i,
    input  logic      read_ack_valid_i,

    // queues entering the error state elsewhere
    input logic [NumQueues-1:0] fail_i,
    input status_e [NumQueues-1:0] fail_code_i,

    // retire and abort to opw_sched, the job and packet index are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  retire_t   retire_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      retire_valid_i,
    output queue_id_t abort_queue_o,
    output status_e   abort_code_o,
    output logic      abort_valid_o,
    input  logic      abort_ready_i,
    input  queue_id_t launch_busy_queue_i,
    input  logic      launch_busy_valid_i
);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [1:0] {
    BufferEmpty     = 2'd0,
    BufferHeld      = 2'd1,
    BufferLaunching = 2'd2,
    BufferBarrier   = 2'd3
  } buffer_state_e;

  typedef enum logic [3:0] {
    WordBaseLo   = 4'd0,
    WordBaseHi   = 4'd1,
    WordSizeLog2 = 4'd2,
    WordPasid    = 4'd3,
    WordReadLo   = 4'd4,
    WordReadHi   = 4'd5,
    WordCtrl     = 4'd6,
    WordStatus   = 4'd7,
    WordWrIndex  = 4'd8,
    WordRdIndex  = 4'd9,
    WordFetch    = 4'd10,
    WordHeld     = 4'd11
  } qreg_word_e;

  localparam int unsigned MaxSizeLog2 = 16;

  // Every status code fits in four bits, so only those are kept per queue
  localparam int unsigned CodeWidth = 4;
  typedef logic [CodeWidth-1:0] code_t;

  typedef struct packed {
    logic [AxiAddrWidth-1:6] base;
    logic [AxiAddrWidth-1:2] read_addr;
    logic [4:0]              size_log2;
    pasid_t                  pasid;
  } context_t;

  typedef struct packed {
    logic [AxiAddrWidth-1:6] base;
    logic [4:0]              size_log2;
    pasid_t                  pasid;
  } fetch_context_t;

  // ===========================================================================
  // State
  // ===========================================================================

  queue_state_e   [NumQueues-1:0]                 state_q;
  code_t          [NumQueues-1:0]                 code_q;
  logic           [NumQueues-1:0]                 context_set_q;
  logic           [NumQueues-1:0]                 ahead_q;

  logic                                           qreg_accept;
  logic                                           context_write;
  context_t                                       context_wdata;
  logic                                           shared_read;
  queue_id_t                                      shared_queue;
  context_t                                       shared_context;
  fetch_context_t                                 fetch_context;
  fetch_context_t                                 fetch_context_wdata;
  logic           [NumQueues-1:0]                 in_flight_q;
  buffer_state_e  [NumQueues-1:0]                 buffer_q;
  logic           [NumQueues-1:0]                 barrier_bit_q;
  logic           [NumQueues-1:0]                 barrier_kind_q;
  logic           [NumQueues-1:0]                 backoff_q;
  logic           [NumQueues-1:0][CountWidth-1:0] jobs_q;
  logic           [NumQueues-1:0][CountWidth-1:0] held_q;
  logic           [NumQueues-1:0][CountWidth-1:0] releases_q;
  logic           [NumQueues-1:0]                 read_dirty_q;
  logic           [NumQueues-1:0][CountWidth-1:0] read_writes_q;
  logic           [NumQueues-1:0]                 abort_note_q;

  // ===========================================================================
  // Doorbell pipeline
  // ===========================================================================

  // Stage one reads the tables and subtracts, stage two compares and writes.
  logic                                           door_read_valid_q;
  queue_id_t                                      door_read_queue_q;
  index_t                                         door_read_value_q;
  logic                                           door_check_valid_q;
  queue_id_t                                      door_check_queue_q;
  index_t                                         door_check_value_q;
  logic                                           door_check_ahead_q;
  logic                                           door_check_over_q;

  logic                                           door_check_fire;
  logic                                           door_check_write;
  logic                                           door_check_log;
  logic                                           door_check_fail;
  index_t                                         door_write_index;
  index_t                                         door_ahead_diff;
  index_t                                         door_over_diff;
  logic           [         32:0]                 door_ring_size;

  logic                                           qreg_valid_q;
  qreg_req_t                                      qreg_q;
  logic                                           qreg_done;
  logic                                           qreg_error;
  logic           [         31:0]                 qreg_rdata;

  logic                                           log_valid_q;
  err_event_t                                     log_q;
  logic                                           log_free;

  assign log_free = !log_valid_q || err_event_ready_i;

  assign door_check_log = door_check_valid_q
                        && (state_q[door_check_queue_q] != QueueActive
                            || (door_check_ahead_q && door_check_over_q));
  assign door_check_fire = door_check_valid_q && (!door_check_log || log_free);
  assign door_check_write = door_check_fire && state_q[door_check_queue_q] == QueueActive
                          && door_check_ahead_q && !door_check_over_q;
  assign door_check_fail = door_check_fire && state_q[door_check_queue_q] == QueueActive
                         && door_check_ahead_q && door_check_over_q;

  // Bypass the write of the check stage, or two doorbells of one queue in
  // consecutive cycles would compare against the old write index and a late
  // stale doorbell could move it backwards.
  // The doorbell read stage and a held register request never meet, so they
  // share one read port of each index table.
  queue_id_t index_queue;
  index_t    index_write;
  index_t    index_fetch;
  index_t    index_read;

  // The port address is a flop of its own, loaded with whichever of the two
  // is accepted, to keep the select off the doorbell subtract path.
  queue_id_t index_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_queue_q <= '0;
    end else if (doorbell_taken_o) begin
      index_queue_q <= doorbell_i.queue_id;
    end else if (qreg_accept) begin
      index_queue_q <= qreg_req_i.queue_id;
    end
  end

  assign index_queue = index_queue_q;

  always_comb begin
    door_write_index = index_write;
    if (door_check_write && door_check_queue_q == door_read_queue_q) begin
      door_write_index = door_check_value_q;
    end
    door_ahead_diff = door_read_value_q - door_write_index;
    door_over_diff  = door_read_value_q - index_read;
    door_ring_size  = 33'(1) << shared_context.size_log2;
  end

  assign doorbell_ready_o = !qreg_req_valid_i && !qreg_valid_q
                          && (!door_read_valid_q || !door_check_valid_q || door_check_fire);
  assign doorbell_taken_o = doorbell_valid_i && doorbell_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      door_read_valid_q  <= 1'b0;
      door_read_queue_q  <= '0;
      door_read_value_q  <= '0;
      door_check_valid_q <= 1'b0;
      door_check_queue_q <= '0;
      door_check_value_q <= '0;
      door_check_ahead_q <= 1'b0;
      door_check_over_q  <= 1'b0;
    end else begin
      if (door_check_fire) begin
        door_check_valid_q <= 1'b0;
      end
      if (door_read_valid_q && (!door_check_valid_q || door_check_fire)) begin
        door_check_valid_q <= 1'b1;
        door_check_queue_q <= door_read_queue_q;
        door_check_value_q <= door_read_value_q;
        door_check_ahead_q <= !door_ahead_diff[IndexWidth-1] && door_ahead_diff != '0;
        door_check_over_q  <= {1'b0, door_over_diff} > door_ring_size;
        door_read_valid_q  <= 1'b0;
      end
      if (doorbell_taken_o) begin
        door_read_valid_q <= 1'b1;
        door_read_queue_q <= doorbell_i.queue_id;
        door_read_value_q <= doorbell_i.index;
      end
    end
  end

  // ===========================================================================
  // Context RAMs
  // ===========================================================================

  // Two copies take the same writes. The fetch copy serves only the fetch
  // address stage. The shared copy serves the doorbell, register requests and
  // the read-index write-back, in that order of priority.
  assign fetch_context_wdata.base      = context_wdata.base;
  assign fetch_context_wdata.size_log2 = context_wdata.size_log2;
  assign fetch_context_wdata.pasid     = context_wdata.pasid;

  opw_ram_1r1w #(
      .Depth(NumQueues),
      .Width($bits(fetch_context_t))
  ) u_fetch_context (
      .clk_i  (clk_i),
      .we_i   (context_write),
      .waddr_i(qreg_q.queue_id),
      .wdata_i(fetch_context_wdata),
      .re_i   (fetch_ctx_read_i),
      .raddr_i(fetch_ctx_queue_i),
      .rdata_o(fetch_context)
  );

  opw_ram_1r1w #(
      .Depth(NumQueues),
      .Width($bits(context_t))
  ) u_shared_context (
      .clk_i  (clk_i),
      .we_i   (context_write),
      .waddr_i(qreg_q.queue_id),
      .wdata_i(context_wdata),
      .re_i   (shared_read),
      .raddr_i(shared_queue),
      .rdata_o(shared_context)
  );

  // The doorbell read stage can hold, and it reads its ring size from the
  // shared copy for as long as it holds, so the write-back waits behind it.
  assign writeback_ctx_grant_o = !doorbell_taken_o && !qreg_accept && !door_read_valid_q;
  assign shared_read = doorbell_taken_o || qreg_accept || writeback_ctx_read_i;

  always_comb begin
    if (doorbell_taken_o) begin
      shared_queue = doorbell_i.queue_id;
    end else if (qreg_accept) begin
      shared_queue = qreg_req_i.queue_id;
    end else begin
      shared_queue = writeback_ctx_queue_i;
    end
  end

  assign fetch_base_o      = {fetch_context.base, 6'd0};
  assign fetch_size_log2_o = fetch_context.size_log2;
  assign fetch_pasid_o     = fetch_context.pasid;
  assign writeback_addr_o  = shared_context.read_addr;
  assign writeback_pasid_o = shared_context.pasid;

  // ===========================================================================
  // Queue context requests
  // ===========================================================================

  queue_id_t qreg_queue;
  logic      qreg_write;
  logic      qreg_disabled;
  logic      qreg_drained;
  logic      qreg_abort;
  logic      qreg_enable;
  logic      qreg_disable;
  logic      qreg_log;
  logic      qreg_first_q;
  context_t  qreg_context;

  assign qreg_queue = qreg_q.queue_id;

  // A context that was never written reads as zero, as after reset, so the RAM
  // needs no clearing pass.
  assign qreg_context = context_set_q[qreg_queue] ? shared_context : '0;
  assign qreg_write = qreg_q.write;
  assign qreg_disabled = state_q[qreg_queue] == QueueDisabled;
  assign qreg_drained = !in_flight_q[qreg_queue] && buffer_q[qreg_queue] != BufferLaunching
                      && releases_q[qreg_queue] == '0 && !read_dirty_q[qreg_queue]
                      && read_writes_q[qreg_queue] == '0 && !abort_note_q[qreg_queue];

  assign qreg_req_ready_o = !qreg_valid_q && !door_read_valid_q && !door_check_valid_q;
  assign qreg_accept = qreg_req_valid_i && qreg_req_ready_o;

  // Outcome of the held request
  always_comb begin
    qreg_done    = 1'b0;
    qreg_error   = 1'b0;
    qreg_rdata   = '0;
    qreg_abort   = 1'b0;
    qreg_enable  = 1'b0;
    qreg_disable = 1'b0;
    qreg_log     = 1'b0;
    if (qreg_valid_q) begin
      qreg_done = 1'b1;
      unique case (qreg_q.word)
        WordBaseLo:   qreg_rdata = {qreg_context.base[31:6], 6'd0};
        WordBaseHi:   qreg_rdata = qreg_context.base[63:32];
        WordSizeLog2: qreg_rdata = {27'd0, qreg_context.size_log2};
        WordPasid:    qreg_rdata = {{(32 - PasidWidth) {1'b0}}, qreg_context.pasid};
        WordReadLo:   qreg_rdata = {qreg_context.read_addr[31:2], 2'd0};
        WordReadHi:   qreg_rdata = qreg_context.read_addr[63:32];
        WordCtrl:     qreg_rdata = {31'd0, qreg_disabled ? 1'b0 : 1'b1};
        WordStatus: begin
          qreg_rdata = {16'(code_q[qreg_queue]), 8'(jobs_q[qreg_queue]), 6'd0, state_q[qreg_queue]};
        end
        WordWrIndex:  qreg_rdata = index_write;
        WordRdIndex:  qreg_rdata = index_read;
        WordFetch:    qreg_rdata = index_fetch;
        WordHeld:     qreg_rdata = 32'($signed(held_q[qreg_queue]));
        default: begin
          qreg_rdata = '0;
          qreg_error = 1'b1;
        end
      endcase

      if (qreg_write) begin
        unique case (qreg_q.word)
          WordBaseLo, WordBaseHi, WordSizeLog2, WordPasid, WordReadLo, WordReadHi,
          WordRdIndex: begin
            qreg_error = !qreg_disabled;
          end
          WordCtrl: begin
            if (qreg_q.wdata[1]) begin
              qreg_abort = state_q[qreg_queue] == QueueActive;
              qreg_log   = qreg_abort;
              qreg_done  = !qreg_abort || log_free;
            end else if (qreg_q.wdata[0]) begin
              if (qreg_disabled) begin
                qreg_error  = qreg_context.size_log2 == '0
                            || qreg_context.size_log2 > 5'(MaxSizeLog2);
                qreg_enable = !qreg_error;
              end
            end else if (!qreg_disabled) begin
              // A disable waits for the queue's fetches and releases, and is
              // refused while jobs or barriers are in flight.
              if (jobs_q[qreg_queue] != '0) begin
                qreg_error = 1'b1;
              end else begin
                qreg_disable = qreg_drained;
                qreg_done    = qreg_drained;
              end
            end
          end
          default: qreg_error = 1'b1;
        endcase
        qreg_rdata = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qreg_valid_q     <= 1'b0;
      qreg_first_q     <= 1'b0;
      qreg_q           <= '0;
      qreg_rsp_valid_o <= 1'b0;
    end else begin
      qreg_rsp_valid_o <= 1'b0;
      qreg_first_q     <= qreg_accept;
      if (qreg_done) begin
        qreg_valid_q     <= 1'b0;
        qreg_rsp_valid_o <= 1'b1;
      end
      if (qreg_accept) begin
        qreg_valid_q <= 1'b1;
        qreg_q       <= qreg_req_i;
      end
    end
  end

  // Context words are written by read-modify-write of the whole entry
  always_comb begin
    context_write = 1'b0;
    context_wdata = qreg_context;
    if (qreg_done && qreg_write && !qreg_error) begin
      unique case (qreg_q.word)
        WordBaseLo: begin
          context_write            = 1'b1;
          context_wdata.base[31:6] = qreg_q.wdata[31:6];
        end
        WordBaseHi: begin
          context_write             = 1'b1;
          context_wdata.base[63:32] = qreg_q.wdata;
        end
        WordSizeLog2: begin
          context_write           = 1'b1;
          context_wdata.size_log2 = qreg_q.wdata[4:0];
        end
        WordPasid: begin
          context_write       = 1'b1;
          context_wdata.pasid = qreg_q.wdata[PasidWidth-1:0];
        end
        WordReadLo: begin
          context_write                 = 1'b1;
          context_wdata.read_addr[31:2] = qreg_q.wdata[31:2];
        end
        WordReadHi: begin
          context_write                  = 1'b1;
          context_wdata.read_addr[63:32] = qreg_q.wdata;
        end
        default: ;
      endcase
    end
  end

  // The response is registered, so hold its data for that cycle.
  qreg_rsp_t qreg_rsp_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qreg_rsp_q <= '0;
    end else if (qreg_done) begin
      qreg_rsp_q <= '{rdata: qreg_rdata, error: qreg_error};
    end
  end

  assign qreg_rsp_o = qreg_rsp_q;

  // ===========================================================================
  // Error log entries
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_q       <= '0;
    end else begin
      if (err_event_ready_i) begin
        log_valid_q <= 1'b0;
      end
      if (door_check_fire && door_check_log) begin
        log_valid_q        <= 1'b1;
        log_q.queue_id     <= door_check_queue_q;
        log_q.packet_index <= door_check_value_q;
        log_q.code         <= StatusBadDoorbell;
        log_q.addr         <= '0;
      end else if (qreg_done && qreg_log) begin
        log_valid_q        <= 1'b1;
        log_q.queue_id     <= qreg_queue;
        log_q.packet_index <= index_read;
        log_q.code         <= StatusAborted;
        log_q.addr         <= '0;
      end
    end
  end

  assign err_event_o       = log_q;
  assign err_event_valid_o = log_valid_q;

  // ===========================================================================
  // Abort notes to opw_sched
  // ===========================================================================

  // The note of a queue waits while a packet of that queue sits in the launch
  // stages, so opw_sched always sees the launch before the abort.
  logic      [NumQueues-1:0] abort_ready_mask;
  logic                      abort_found;
  queue_id_t                 abort_pick;

  always_comb begin
    abort_ready_mask = abort_note_q;
    if (launch_busy_valid_i) begin
      abort_ready_mask[launch_busy_queue_i] = 1'b0;
    end
    for (int q = 0; q < NumQueues; q++) begin
      if (buffer_q[q] == BufferLaunching) begin
        abort_ready_mask[q] = 1'b0;
      end
    end
    abort_found = 1'b0;
    abort_pick  = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if (abort_ready_mask[q]) begin
        abort_found = 1'b1;
        abort_pick  = queue_id_t'(q);
      end
    end
  end

  logic      abort_valid_q;
  queue_id_t abort_queue_q;
  status_e   abort_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_q <= 1'b0;
      abort_queue_q <= '0;
      abort_code_q  <= StatusQueueError;
    end else begin
      if (abort_valid_q && abort_ready_i) begin
        abort_valid_q <= 1'b0;
      end
      if ((!abort_valid_q || abort_ready_i) && abort_found) begin
        abort_valid_q <= 1'b1;
        abort_queue_q <= abort_pick;
        abort_code_q  <= (code_q[abort_pick] == code_t'(StatusAborted)) ? StatusAborted : StatusQueueError;
      end
    end
  end

  assign abort_valid_o = abort_valid_q;
  assign abort_queue_o = abort_queue_q;
  assign abort_code_o  = abort_code_q;

  // ===========================================================================
  // Index tables
  // ===========================================================================

  logic   enable_write;
  logic   rd_index_write;
  index_t launch_write_index;
  index_t launch_done_next;

  assign launch_done_next = launch_done_index_i + 1'b1;

  assign enable_write = qreg_done && qreg_write && !qreg_error && qreg_enable;
  assign rd_index_write = qreg_done && qreg_write && !qreg_error && qreg_q.word == WordRdIndex;

  // The doorbell check and an enable never meet, so they share one write port
  opw_cmdq_index #(
      .Cfg      (Cfg),
      .NumReads (2),
      .NumWrites(1)
  ) u_write_index (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .raddr_i({launch_done_queue_i, index_queue}),
      .rdata_o({launch_write_index, index_write}),
      .we_i   (door_check_write || enable_write),
      .waddr_i(door_check_write ? door_check_queue_q : qreg_queue),
      .wdata_i(door_check_write ? door_check_value_q : index_read)
  );

  // The launched packet's own index is the fetch index, so no read is needed
  opw_cmdq_index #(
      .Cfg      (Cfg),
      .NumReads (2),
      .NumWrites(2)
  ) u_fetch_index (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .raddr_i({fetch_issue_queue_i, index_queue}),
      .rdata_o({fetch_issue_index_o, index_fetch}),
      .we_i   ({enable_write, launch_done_valid_i}),
      .waddr_i({qreg_queue, launch_done_queue_i}),
      .wdata_i({index_read, launch_done_next})
  );

  // A failed release leaves the slot owned, so the read index stays
  opw_cmdq_index #(
      .Cfg      (Cfg),
      .NumReads (3),
      .NumWrites(2)
  ) u_read_index (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .raddr_i({header_ack_queue_i, writeback_ctx_queue_i, index_queue}),
      .rdata_o({header_ack_index_o, writeback_index_o, index_read}),
      .we_i   ({rd_index_write, header_ack_valid_i && header_ack_ok_i}),
      .waddr_i({qreg_queue, header_ack_queue_i}),
      .wdata_i({qreg_q.wdata, header_ack_index_o + 1'b1})
  );

  // ===========================================================================
  // Table update
  // ===========================================================================

  logic abort_taken;

  assign abort_taken = (!abort_valid_q || abort_ready_i) && abort_found;

  // Counters that can move up and down for one queue in one cycle
  logic [NumQueues-1:0][CountWidth-1:0] jobs_next;
  logic [NumQueues-1:0][CountWidth-1:0] releases_next;
  logic [NumQueues-1:0][CountWidth-1:0] read_writes_next;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      jobs_next[q]        = jobs_q[q];
      releases_next[q]    = releases_q[q];
      read_writes_next[q] = read_writes_q[q];
      if (launch_done_valid_i && launch_done_queue_i == queue_id_t'(q)) begin
        jobs_next[q]     = jobs_next[q] + 1'b1;
        releases_next[q] = releases_next[q] + 1'b1;
      end
      if (barrier_end_valid_i && barrier_end_queue_i == queue_id_t'(q)) begin
        jobs_next[q] = jobs_next[q] - 1'b1;
      end
      if (retire_valid_i && retire_i.queue_id == queue_id_t'(q)) begin
        jobs_next[q] = jobs_next[q] - 1'b1;
      end
      if (header_ack_valid_i && header_ack_queue_i == queue_id_t'(q)) begin
        releases_next[q] = releases_next[q] - 1'b1;
      end
      if (read_issue_valid_i && read_issue_queue_i == queue_id_t'(q)) begin
        read_writes_next[q] = read_writes_next[q] + 1'b1;
      end
      if (read_ack_valid_i && read_ack_queue_i == queue_id_t'(q)) begin
        read_writes_next[q] = read_writes_next[q] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= '{default: QueueDisabled};
      code_q         <= '{default: code_t'(StatusOk)};
      ahead_q        <= '0;
      context_set_q  <= '0;
      in_flight_q    <= '0;
      buffer_q       <= '{default: BufferEmpty};
      barrier_bit_q  <= '0;
      barrier_kind_q <= '0;
      backoff_q      <= '0;
      jobs_q         <= '0;
      held_q         <= '0;
      releases_q     <= '0;
      read_dirty_q   <= '0;
      read_writes_q  <= '0;
      abort_note_q   <= '0;
    end else begin
      // fetch
      if (fetch_issue_valid_i) begin
        in_flight_q[fetch_issue_queue_i] <= 1'b1;
      end
      if (fetch_done_valid_i) begin
        in_flight_q[fetch_done_queue_i] <= 1'b0;
        if (state_q[fetch_done_queue_i] == QueueActive) begin
          if (fetch_done_owned_i) begin
            buffer_q[fetch_done_queue_i]       <= BufferHeld;
            barrier_bit_q[fetch_done_queue_i]  <= fetch_done_barrier_bit_i;
            barrier_kind_q[fetch_done_queue_i] <= fetch_done_barrier_packet_i;
          end
          if (fetch_done_invalid_i) begin
            backoff_q[fetch_done_queue_i] <= 1'b1;
          end
        end
      end
      if (backoff_done_valid_i) begin
        backoff_q[backoff_done_queue_i] <= 1'b0;
      end

      // launch
      if (launch_pick_valid_i) begin
        buffer_q[launch_pick_queue_i] <= BufferLaunching;
      end
      if (launch_done_valid_i) begin
        buffer_q[launch_done_queue_i] <= launch_done_barrier_i ? BufferBarrier : BufferEmpty;
        ahead_q[launch_done_queue_i]  <= launch_done_next != launch_write_index;
      end
      if (barrier_end_valid_i) begin
        buffer_q[barrier_end_queue_i] <= BufferEmpty;
      end

      // A doorbell write index is past the fetch index of its queue
      if (door_check_write) begin
        ahead_q[door_check_queue_q] <= 1'b1;
      end

      jobs_q        <= jobs_next;
      releases_q    <= releases_next;
      read_writes_q <= read_writes_next;

      // HELD is signed, because the RESUME of a suspended packet can retire
      // before that packet's own retire arrives.
      if (retire_valid_i) begin
        if (!retire_i.resume && retire_i.status == StatusSuspended) begin
          held_q[retire_i.queue_id] <= held_q[retire_i.queue_id] + 1'b1;
        end
        if (retire_i.resume && retire_i.status != StatusSuspended) begin
          held_q[retire_i.origin_queue] <= held_q[retire_i.origin_queue] - 1'b1;
        end
      end

      // release
      if (read_issue_valid_i) begin
        read_dirty_q[read_issue_queue_i] <= 1'b0;
      end
      // an acknowledgement in the same cycle as the read-index issue sets the
      // dirty bit again, so the newer index is written too
      if (header_ack_valid_i && header_ack_ok_i) begin
        read_dirty_q[header_ack_queue_i] <= 1'b1;
      end

      // errors raised elsewhere
      for (int q = 0; q < NumQueues; q++) begin
        if (fail_i[q] && state_q[q] == QueueActive) begin
          state_q[q]      <= QueueError;
          code_q[q]       <= code_t'(fail_code_i[q]);
          abort_note_q[q] <= 1'b1;
          if (buffer_q[q] == BufferHeld && !(launch_pick_valid_i
                                              && launch_pick_queue_i == queue_id_t'(q))) begin
            buffer_q[q] <= BufferEmpty;
          end
        end
      end
      if (door_check_fail) begin
        state_q[door_check_queue_q]      <= QueueError;
        code_q[door_check_queue_q]       <= code_t'(StatusBadDoorbell);
        abort_note_q[door_check_queue_q] <= 1'b1;
        if (buffer_q[door_check_queue_q] == BufferHeld
            && !(launch_pick_valid_i && launch_pick_queue_i == door_check_queue_q)) begin
          buffer_q[door_check_queue_q] <= BufferEmpty;
        end
      end
      if (abort_taken) begin
        abort_note_q[abort_pick] <= 1'b0;
      end

      // queue context writes
      if (qreg_done && qreg_write && !qreg_error) begin
        if (context_write) begin
          context_set_q[qreg_queue] <= 1'b1;
        end
        if (qreg_abort) begin
          state_q[qreg_queue]      <= QueueError;
          code_q[qreg_queue]       <= code_t'(StatusAborted);
          abort_note_q[qreg_queue] <= 1'b1;
          if (buffer_q[qreg_queue] == BufferHeld
              && !(launch_pick_valid_i && launch_pick_queue_i == qreg_queue)) begin
            buffer_q[qreg_queue] <= BufferEmpty;
          end
        end
        if (qreg_enable) begin
          state_q[qreg_queue]   <= QueueActive;
          code_q[qreg_queue]    <= code_t'(StatusOk);
          ahead_q[qreg_queue]   <= 1'b0;
          held_q[qreg_queue]    <= '0;
          backoff_q[qreg_queue] <= 1'b0;
        end
        if (qreg_disable) begin
          state_q[qreg_queue] <= QueueDisabled;
          code_q[qreg_queue]  <= code_t'(StatusOk);
          if (buffer_q[qreg_queue] == BufferHeld) begin
            buffer_q[qreg_queue] <= BufferEmpty;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      held_packet_o[q] = buffer_q[q] == BufferHeld;
      launching_o[q] = buffer_q[q] == BufferLaunching;
      barrier_wait_o[q] = buffer_q[q] == BufferBarrier;
      hold_ok_o[q]         = !barrier_bit_q[q]
                           || (jobs_q[q] == '0 && (held_q[q] == '0 || held_q[q][CountWidth-1]));
      aborted_o[q] = code_q[q] == code_t'(StatusAborted);
      disable_pending_o[q] = qreg_valid_q && qreg_queue == queue_id_t'(q);
      busy_o[q]            = in_flight_q[q] || jobs_q[q] != '0 || releases_q[q] != '0
                           || read_dirty_q[q] || read_writes_q[q] != '0;
    end
  end

  assign state_o        = state_q;
  assign ahead_o        = ahead_q;
  assign held_barrier_o = barrier_kind_q;
  assign in_flight_o    = in_flight_q;
  assign backoff_o      = backoff_q;
  assign read_dirty_o   = read_dirty_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  doorbell_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    doorbell_valid_i && !doorbell_ready_o |=> doorbell_valid_i && $stable(
      doorbell_i
  ));

  abort_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_valid_o && !abort_ready_i |=> abort_valid_o && $stable(
      abort_queue_o
  ));

  // Only a CTRL write that waits for its queue to drain or for the log is
  // held past its first cycle, and it reads no context word.
  context_first_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qreg_valid_q && !qreg_first_q |-> qreg_write && qreg_q.word == WordCtrl);

  fetch_context_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_ctx_read_i |-> context_set_q[fetch_ctx_queue_i]);

  writeback_context_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    writeback_ctx_read_i |-> writeback_ctx_grant_o && context_set_q[writeback_ctx_queue_i]);

  for (genvar q = 0; q < NumQueues; q++) begin : gen_code_checks
    fail_code_fits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fail_i[q] |-> 16'(fail_code_i[q]) < 16'(1 << CodeWidth));
  end

  fetch_issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_issue_valid_i |-> !in_flight_q[fetch_issue_queue_i]);

  fetch_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_done_valid_i |-> in_flight_q[fetch_done_queue_i]);

  launch_from_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    launch_pick_valid_i |-> buffer_q[launch_pick_queue_i] == BufferHeld);

  retire_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_valid_i |-> jobs_q[retire_i.queue_id] != '0);

  header_ack_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    header_ack_valid_i |-> releases_q[header_ack_queue_i] != '0);

  launch_index_is_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    launch_done_valid_i |-> launch_done_index_i == u_fetch_index.entry_q[launch_done_queue_i]);

  release_after_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    header_ack_valid_i |-> u_read_index.entry_q[header_ack_queue_i] != u_fetch_index.entry_q[header_ack_queue_i]);

  index_ports_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(door_read_valid_q && qreg_valid_q));

  index_port_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    door_read_valid_q || qreg_valid_q |->
    index_queue_q == (door_read_valid_q ? door_read_queue_q : qreg_q.queue_id));

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue_checks
    ahead_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_q[q] == (u_fetch_index.entry_q[q] != u_write_index.entry_q[q]));

    read_not_past_fetch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[q] == QueueActive |-> (u_fetch_index.entry_q[q] - u_read_index.entry_q[q]) <= (u_write_index.entry_q[q] - u_read_index.entry_q[q]));
  end
`endif

endmodule
