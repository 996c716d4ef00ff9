// =============================================================================
// opw_cmdq_core.sv : Packet buffer, launch, release and control writes
// =============================================================================

module opw_cmdq_core
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg,
    localparam int unsigned NumQueues = Cfg.NumQueues
) (
    input logic clk_i,
    input logic rst_sync_ni,
    input logic enable_i,

    // opw_csr
    output err_event_t err_event_o,
    output logic       err_event_valid_o,
    input  logic       err_event_ready_i,

    // opw_wr control client
    output wr_ctrl_req_t wr_req_o,
    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_ctrl_rsp_t wr_rsp_i,        // responses are matched in order, not by tag
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         wr_rsp_valid_i,
    output logic         wr_rsp_ready_o,

    // opw_sched
    output launch_t     launch_o,
    output logic        launch_valid_o,
    input  logic        launch_ready_i,
    // the origin queue and job are used by the queue table only
    /* verilator lint_off UNUSEDSIGNAL */
    input  retire_t     retire_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        retire_valid_i,
    output logic        retire_ready_o,
    output perf_event_t perf_o,
    output logic        busy_o,

    // queue table
    input  logic                            doorbell_taken_i,
    input  err_event_t                      table_event_i,
    input  logic                            table_event_valid_i,
    output logic                            table_event_ready_o,
    input  queue_state_e [   NumQueues-1:0] state_i,
    input  logic         [   NumQueues-1:0] ahead_i,
    input  logic         [   NumQueues-1:0] in_flight_i,
    input  logic         [   NumQueues-1:0] held_packet_i,
    input  logic         [   NumQueues-1:0] launching_i,
    input  logic         [   NumQueues-1:0] barrier_wait_i,
    input  logic         [   NumQueues-1:0] queue_backoff_i,
    input  logic         [   NumQueues-1:0] read_dirty_i,
    input  logic         [   NumQueues-1:0] hold_ok_i,
    input  logic         [   NumQueues-1:0] held_barrier_i,
    input  logic         [   NumQueues-1:0] disable_pending_i,
    input  logic         [   NumQueues-1:0] queue_busy_i,
    input  logic                            stop_pending_i,
    input  queue_id_t                       stop_queue_i,
    input  logic                            door_fail_i,
    input  queue_id_t                       door_queue_i,
    output queue_id_t                       writeback_ctx_queue_o,
    output logic                            writeback_ctx_read_o,
    input  logic                            writeback_ctx_grant_i,
    input  logic         [AxiAddrWidth-1:2] writeback_ctx_addr_i,
    input  pasid_t                          writeback_ctx_pasid_i,
    input  index_t                          writeback_index_i,
    output queue_id_t                       launch_pick_queue_o,
    output logic                            launch_pick_valid_o,
    output queue_id_t                       launch_done_queue_o,
    output logic                            launch_done_valid_o,
    output logic                            launch_done_barrier_o,
    output index_t                          launch_done_index_o,
    output queue_id_t                       launch_drop_queue_o,
    output logic                            launch_drop_valid_o,
    output queue_id_t                       header_ack_queue_o,
    output logic                            header_ack_valid_o,
    output logic                            header_ack_ok_o,
    input  index_t                          header_ack_index_i,
    output queue_id_t                       read_issue_queue_o,
    output logic                            read_issue_valid_o,
    output queue_id_t                       read_ack_queue_o,
    output logic                            read_ack_valid_o,
    output logic         [   NumQueues-1:0] fail_o,
    output status_e      [   NumQueues-1:0] fail_code_o,
    output logic                            retire_taken_o,
    output queue_id_t                       launch_busy_queue_o,
    output logic                            launch_busy_valid_o,

    // barrier engine
    output logic            barrier_start_o,
    output barrier_packet_t barrier_packet_o,
    output logic            barrier_grant_o,
    output beat_t           barrier_data_o,
    output index_t          barrier_index_o,
    output pasid_t          barrier_pasid_o,
    input  logic            barrier_read_i,
    input  queue_id_t       barrier_read_queue_i,
    input  wr_ctrl_req_t    barrier_record_i,
    input  logic            barrier_record_valid_i,
    output logic            barrier_record_ready_o,
    output queue_id_t       barrier_ack_queue_o,
    output logic            barrier_ack_valid_o,
    input  logic            barrier_end_valid_i,
    input  queue_id_t       barrier_fail_queue_i,
    input  logic            barrier_fail_valid_i,
    input  status_e         barrier_fail_code_i,
    input  err_event_t      barrier_event_i,
    input  logic            barrier_event_valid_i,
    output logic            barrier_event_ready_o,
    input  logic            barrier_busy_i,

    // packet fetch
    output logic       [   NumQueues-1:0] eligible_o,
    input  queue_id_t                     fetch_fail_queue_i,
    input  logic                          fetch_fail_valid_i,
    input  status_e                       fetch_fail_code_i,
    input  logic                          buffer_write_i,
    input  queue_id_t                     buffer_write_queue_i,
    input  beat_t                         buffer_write_data_i,
    input  index_t                        buffer_write_index_i,
    input  pasid_t                        buffer_write_pasid_i,
    input  logic       [AxiAddrWidth-1:6] buffer_write_slot_i,
    input  err_event_t                    fetch_event_i,
    input  logic                          fetch_event_valid_i,
    output logic                          fetch_event_ready_o,
    input  logic                          fetch_busy_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned WriteDepth = 8;
  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);
  localparam int unsigned NumLogSources = 5;

  typedef enum logic [1:0] {
    WriteHeader = 2'd0,
    WriteRead   = 2'd1,
    WriteRecord = 2'd2
  } write_kind_e;

  typedef struct packed {
    write_kind_e kind;
    queue_id_t   queue_id;
    addr_t       addr;
  } write_flight_t;

  // The slot address, PASID and index ride with the packet, so launch,
  // release and barriers need no context read.
  typedef struct packed {
    logic [AxiAddrWidth-1:6] slot;
    pasid_t                  pasid;
    index_t                  index;
    beat_t                   data;
  } buffer_entry_t;

  // ===========================================================================
  // Signals
  // ===========================================================================

  queue_state_e    [    NumQueues-1:0] state;
  logic            [    NumQueues-1:0] ahead;
  logic            [    NumQueues-1:0] in_flight;
  logic            [    NumQueues-1:0] held_packet;
  logic            [    NumQueues-1:0] launching;
  logic            [    NumQueues-1:0] barrier_wait;
  logic            [    NumQueues-1:0] backoff;
  logic            [    NumQueues-1:0] read_dirty;
  logic            [    NumQueues-1:0] hold_ok;
  logic            [    NumQueues-1:0] held_barrier;
  logic            [    NumQueues-1:0] disable_pending;
  logic            [    NumQueues-1:0] queue_busy;
  logic            [    NumQueues-1:0] eligible;
  logic            [    NumQueues-1:0] launchable;
  logic            [    NumQueues-1:0] recall;
  logic            [    NumQueues-1:0] fail;
  status_e         [    NumQueues-1:0] fail_code;

  logic                                doorbell_taken;
  queue_id_t                           fetch_fail_queue;
  logic                                fetch_fail_valid;
  status_e                             fetch_fail_code;
  logic                                fetch_busy;
  queue_id_t                           writeback_ctx_queue;
  logic                                writeback_ctx_read;
  logic                                writeback_ctx_grant;
  logic            [ AxiAddrWidth-1:2] writeback_ctx_addr;
  pasid_t                              writeback_ctx_pasid;
  index_t                              writeback_index;

  logic                                buffer_write;
  queue_id_t                           buffer_write_queue;
  buffer_entry_t                       buffer_write_entry;
  buffer_entry_t                       buffer_entry;
  logic                                launch_read;
  queue_id_t                           launch_read_queue;
  logic                                barrier_read;
  queue_id_t                           barrier_read_queue;

  queue_id_t                           launch_pick_queue;
  logic                                launch_pick_valid;
  queue_id_t                           launch_done_queue;
  logic                                launch_done_valid;
  logic                                launch_done_barrier;
  index_t                              launch_done_index;
  logic            [ AxiAddrWidth-1:6] launch_done_slot;
  pasid_t                              launch_done_pasid;
  logic                                barrier_start;
  barrier_packet_t                     barrier_packet;
  queue_id_t                           launch_busy_queue;
  logic                                launch_busy_valid;

  logic                                release_room;
  wr_ctrl_req_t                        release_req;
  logic                                release_req_header;
  logic                                release_req_valid;
  logic                                release_req_ready;
  queue_id_t                           read_issue_queue;
  logic                                read_issue_valid;
  logic                                release_busy;

  wr_ctrl_req_t                        record_req;
  logic                                record_req_valid;
  logic                                record_req_ready;
  logic                                barrier_end_valid;
  queue_id_t                           barrier_fail_queue;
  logic                                barrier_fail_valid;
  status_e                             barrier_fail_code;
  logic                                barrier_busy;

  logic                                retire_taken;
  logic                                retire_error;
  logic                                retire_log_valid_q;
  err_event_t                          retire_log_q;
  logic                                record_log_valid_q;
  err_event_t                          record_log_q;

  err_event_t      [NumLogSources-1:0] log_event;
  logic            [NumLogSources-1:0] log_valid;
  logic            [NumLogSources-1:0] log_ready;

  // ===========================================================================
  // Queue tables
  // ===========================================================================

  queue_id_t                           header_ack_queue;
  logic                                header_ack_valid;
  logic                                header_ack_ok;
  index_t                              header_ack_index;
  queue_id_t                           read_ack_queue;
  logic                                read_ack_valid;
  queue_id_t                           record_ack_queue;
  logic                                record_ack_valid;

  assign doorbell_taken = doorbell_taken_i;
  assign log_event[0] = table_event_i;
  assign log_valid[0] = table_event_valid_i;
  assign table_event_ready_o = log_ready[0];
  assign state = state_i;
  assign ahead = ahead_i;
  assign in_flight = in_flight_i;
  assign held_packet = held_packet_i;
  assign launching = launching_i;
  assign barrier_wait = barrier_wait_i;
  assign backoff = queue_backoff_i;
  assign read_dirty = read_dirty_i;
  assign hold_ok = hold_ok_i;
  assign held_barrier = held_barrier_i;
  assign disable_pending = disable_pending_i;
  assign queue_busy = queue_busy_i;
  assign writeback_ctx_queue_o = writeback_ctx_queue;
  assign writeback_ctx_read_o = writeback_ctx_read;
  assign writeback_ctx_grant = writeback_ctx_grant_i;
  assign writeback_ctx_addr = writeback_ctx_addr_i;
  assign writeback_ctx_pasid = writeback_ctx_pasid_i;
  assign writeback_index = writeback_index_i;
  assign launch_pick_queue_o = launch_pick_queue;
  assign launch_pick_valid_o = launch_pick_valid;
  assign launch_done_queue_o = launch_done_queue;
  assign launch_done_valid_o = launch_done_valid;
  assign launch_done_barrier_o = launch_done_barrier;
  assign launch_done_index_o = launch_done_index;
  assign barrier_end_valid = barrier_end_valid_i;
  assign header_ack_queue_o = header_ack_queue;
  assign header_ack_valid_o = header_ack_valid;
  assign header_ack_ok_o = header_ack_ok;
  assign header_ack_index = header_ack_index_i;
  assign read_issue_queue_o = read_issue_queue;
  assign read_issue_valid_o = read_issue_valid;
  assign read_ack_queue_o = read_ack_queue;
  assign read_ack_valid_o = read_ack_valid;
  assign fail_o = fail;
  assign fail_code_o = fail_code;
  assign retire_taken_o = retire_taken;
  assign launch_busy_queue_o = launch_busy_queue;
  assign launch_busy_valid_o = launch_busy_valid;

  // A held register request of a queue stops its fetch and launch, so a
  // disable never meets a pick of the packet that it discards.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      eligible[q]   = enable_i && state[q] == QueueActive && !in_flight[q] && !held_packet[q]
                    && !launching[q] && !barrier_wait[q] && !backoff[q]
                    && ahead[q] && !disable_pending[q];
      launchable[q] = state[q] == QueueActive && held_packet[q] && hold_ok[q]
                    && !disable_pending[q];
    end
  end

  // A command packet in the launch stages goes back to the queue table while
  // the block is disabled or a CTRL write that stops its queue is held, and is
  // dropped when its queue enters the error state. A packet picked in that
  // cycle, command or barrier, is cancelled in the data stage instead. The
  // held write recalls from the first cycle of an abort, before it applies.
  always_comb begin
    recall = fail | {NumQueues{!enable_i}};
    if (door_fail_i) begin
      recall[door_queue_i] = 1'b1;
    end
    if (stop_pending_i) begin
      recall[stop_queue_i] = 1'b1;
    end
  end

  // ===========================================================================
  // Fetch
  // ===========================================================================

  assign eligible_o               = eligible;
  assign fetch_fail_queue         = fetch_fail_queue_i;
  assign fetch_fail_valid         = fetch_fail_valid_i;
  assign fetch_fail_code          = fetch_fail_code_i;
  assign buffer_write             = buffer_write_i;
  assign buffer_write_queue       = buffer_write_queue_i;
  assign buffer_write_entry.data  = buffer_write_data_i;
  assign buffer_write_entry.index = buffer_write_index_i;
  assign buffer_write_entry.pasid = buffer_write_pasid_i;
  assign buffer_write_entry.slot  = buffer_write_slot_i;
  assign log_event[1]             = fetch_event_i;
  assign log_valid[1]             = fetch_event_valid_i;
  assign fetch_event_ready_o      = log_ready[1];
  assign fetch_busy               = fetch_busy_i;

  // ===========================================================================
  // Packet buffer
  // ===========================================================================

  // One entry a queue, written by the fetch response and read by the launch
  // stage or, when launch leaves the port idle, by the barrier engine.
  opw_ram_1r1w #(
      .Depth(NumQueues),
      .Width($bits(buffer_entry_t))
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (buffer_write),
      .waddr_i(buffer_write_queue),
      .wdata_i(buffer_write_entry),
      .re_i   (launch_read || barrier_read),
      .raddr_i(launch_read ? launch_read_queue : barrier_read_queue),
      .rdata_o(buffer_entry)
  );

  // ===========================================================================
  // Launch
  // ===========================================================================

  opw_cmdq_launch #(
      .Cfg(Cfg)
  ) u_launch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .launchable_i    (launchable),
      .barrier_i       (held_barrier),
      .release_room_i  (release_room),
      .recall_i        (recall),
      .buffer_read_o   (launch_read),
      .buffer_queue_o  (launch_read_queue),
      .buffer_data_i   (buffer_entry.data),
      .buffer_index_i  (buffer_entry.index),
      .buffer_pasid_i  (buffer_entry.pasid),
      .buffer_slot_i   (buffer_entry.slot),
      .launch_o        (launch_o),
      .launch_valid_o  (launch_valid_o),
      .launch_ready_i  (launch_ready_i),
      .pick_queue_o    (launch_pick_queue),
      .pick_valid_o    (launch_pick_valid),
      .done_queue_o    (launch_done_queue),
      .done_valid_o    (launch_done_valid),
      .done_barrier_o  (launch_done_barrier),
      .done_index_o    (launch_done_index),
      .done_slot_o     (launch_done_slot),
      .done_pasid_o    (launch_done_pasid),
      .drop_queue_o    (launch_drop_queue_o),
      .drop_valid_o    (launch_drop_valid_o),
      .barrier_start_o (barrier_start),
      .barrier_packet_o(barrier_packet),
      .busy_queue_o    (launch_busy_queue),
      .busy_valid_o    (launch_busy_valid)
  );

  // ===========================================================================
  // Release and read-index write-back
  // ===========================================================================

  opw_cmdq_release #(
      .Cfg(Cfg)
  ) u_release (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_queue_i      (launch_done_queue),
      .push_slot_i       (launch_done_slot),
      .push_pasid_i      (launch_done_pasid),
      .push_valid_i      (launch_done_valid),
      .room_o            (release_room),
      .read_dirty_i      (read_dirty),
      .read_index_i      (writeback_index),
      .ctx_queue_o       (writeback_ctx_queue),
      .ctx_read_o        (writeback_ctx_read),
      .ctx_grant_i       (writeback_ctx_grant),
      .ctx_read_addr_i   (writeback_ctx_addr),
      .ctx_pasid_i       (writeback_ctx_pasid),
      .req_o             (release_req),
      .req_header_o      (release_req_header),
      .req_valid_o       (release_req_valid),
      .req_ready_i       (release_req_ready),
      .read_issue_queue_o(read_issue_queue),
      .read_issue_valid_o(read_issue_valid),
      .busy_o            (release_busy)
  );

  // ===========================================================================
  // Barrier engine
  // ===========================================================================

  // The engine reads the packet buffer when the launch stage leaves it idle
  assign barrier_start_o        = barrier_start;
  assign barrier_packet_o       = barrier_packet;
  assign barrier_grant_o        = !launch_read;
  assign barrier_data_o         = buffer_entry.data;
  assign barrier_index_o        = buffer_entry.index;
  assign barrier_pasid_o        = buffer_entry.pasid;
  assign barrier_read           = barrier_read_i;
  assign barrier_read_queue     = barrier_read_queue_i;
  assign record_req             = barrier_record_i;
  assign record_req_valid       = barrier_record_valid_i;
  assign barrier_record_ready_o = record_req_ready;
  assign barrier_ack_queue_o    = record_ack_queue;
  assign barrier_ack_valid_o    = record_ack_valid;
  assign barrier_fail_queue     = barrier_fail_queue_i;
  assign barrier_fail_valid     = barrier_fail_valid_i;
  assign barrier_fail_code      = barrier_fail_code_i;
  assign log_event[2]           = barrier_event_i;
  assign log_valid[2]           = barrier_event_valid_i;
  assign barrier_event_ready_o  = log_ready[2];
  assign barrier_busy           = barrier_busy_i;

  // ===========================================================================
  // Control writes
  // ===========================================================================

  wr_ctrl_req_t  [                1:0] write_source;
  logic          [                1:0] write_source_valid;
  logic          [                1:0] write_source_ready;
  wr_ctrl_req_t                        write_out;
  logic                                write_out_valid;
  logic                                write_index_sel;
  logic                                write_room;
  logic          [WriteCountWidth-1:0] write_count;
  write_flight_t                       write_push;
  write_flight_t                       write_head;
  logic                                write_head_valid;
  logic                                write_in_ready;
  logic                                write_rsp_taken;
  logic                                write_log_valid_q;
  err_event_t                          write_log_q;

  assign write_source[0]       = release_req;
  assign write_source_valid[0] = release_req_valid;
  assign write_source[1]       = record_req;
  assign write_source_valid[1] = record_req_valid;
  assign release_req_ready     = write_source_ready[0];
  assign record_req_ready      = write_source_ready[1];

  // The room check only falls with a transfer, so a raised valid stays up.
  assign write_room            = 32'(write_count) < WriteDepth;

  opw_rr_arb #(
      .T(wr_ctrl_req_t),
      .N(2)
  ) u_write_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i (write_source),
      .req_valid_i(write_source_valid),
      .req_ready_o(write_source_ready),
      .out_data_o (write_out),
      .out_valid_o(write_out_valid),
      .out_ready_i(wr_req_ready_i && write_room),
      .out_index_o(write_index_sel)
  );

  assign wr_req_o       = write_out;
  assign wr_req_valid_o = write_out_valid && write_room;

  always_comb begin
    write_push.queue_id = write_out.tag;
    write_push.addr = write_out.addr;
    if (write_index_sel) begin
      write_push.kind = WriteRecord;
    end else if (release_req_header) begin
      write_push.kind = WriteHeader;
    end else begin
      write_push.kind = WriteRead;
    end
  end

  // Responses of the control client return in request order.
  opw_fifo #(
      .T    (write_flight_t),
      .Depth(WriteDepth)
  ) u_write_flight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (write_push),
      .in_valid_i (wr_req_valid_o && wr_req_ready_i),
      .in_ready_o (write_in_ready),
      .out_data_o (write_head),
      .out_valid_o(write_head_valid),
      .out_ready_i(write_rsp_taken),
      .count_o    (write_count)
  );

  assign wr_rsp_ready_o  = write_head_valid && (!write_log_valid_q || log_ready[3]);
  assign write_rsp_taken = wr_rsp_valid_i && wr_rsp_ready_o;

  assign header_ack_valid = write_rsp_taken && write_head.kind == WriteHeader;
  assign header_ack_ok    = !wr_rsp_i.error;
  assign header_ack_queue = write_head.queue_id;
  assign read_ack_valid   = write_rsp_taken && write_head.kind == WriteRead;
  assign read_ack_queue   = write_head.queue_id;
  assign record_ack_valid = write_rsp_taken && write_head.kind == WriteRecord;
  assign record_ack_queue = write_head.queue_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_log_valid_q <= 1'b0;
      write_log_q       <= '0;
    end else begin
      if (log_ready[3]) begin
        write_log_valid_q <= 1'b0;
      end
      if (write_rsp_taken && wr_rsp_i.error) begin
        write_log_valid_q        <= 1'b1;
        write_log_q.queue_id     <= write_head.queue_id;
        write_log_q.packet_index <= header_ack_index;
        write_log_q.code         <= StatusMemoryError;
        write_log_q.addr         <= write_head.addr;
      end
    end
  end

  assign log_event[3] = write_log_q;
  assign log_valid[3] = write_log_valid_q;

  // ===========================================================================
  // Job errors at retire
  // ===========================================================================

  // A job that ends with its own error code stops its queue and is logged.
  // Jobs ended by the queue error or by an abort carry QUEUE_ERROR or ABORTED
  // and are not logged again. An error on the completion record write adds a
  // second entry, which waits behind the job error.
  assign retire_error = retire_i.status inside {StatusInvalidDescriptor, StatusMemoryError,
                                                StatusScratchOverflow, StatusEccError};
  assign retire_ready_o = !record_log_valid_q && (!retire_log_valid_q || log_ready[4]);
  assign retire_taken = retire_valid_i && retire_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_log_valid_q <= 1'b0;
      retire_log_q       <= '0;
      record_log_valid_q <= 1'b0;
      record_log_q       <= '0;
    end else begin
      if (log_ready[4]) begin
        retire_log_valid_q <= record_log_valid_q;
        retire_log_q       <= record_log_q;
        record_log_valid_q <= 1'b0;
      end

      if (retire_taken && (retire_error || retire_i.cmpl_error)) begin
        retire_log_valid_q        <= 1'b1;
        retire_log_q.queue_id     <= retire_i.queue_id;
        retire_log_q.packet_index <= retire_i.packet_index;
        retire_log_q.code         <= retire_error ? retire_i.status : StatusMemoryError;
        retire_log_q.addr         <= retire_error ? retire_i.err_addr : retire_i.cmpl_addr;
      end
      if (retire_taken && retire_error && retire_i.cmpl_error) begin
        record_log_valid_q        <= 1'b1;
        record_log_q.queue_id     <= retire_i.queue_id;
        record_log_q.packet_index <= retire_i.packet_index;
        record_log_q.code         <= StatusMemoryError;
        record_log_q.addr         <= retire_i.cmpl_addr;
      end
    end
  end

  assign log_event[4] = retire_log_q;
  assign log_valid[4] = retire_log_valid_q;

  // ===========================================================================
  // Errors
  // ===========================================================================

  always_comb begin
    fail      = '0;
    fail_code = '{default: StatusOk};
    if (retire_taken && (retire_error || retire_i.cmpl_error)) begin
      fail[retire_i.queue_id]      = 1'b1;
      fail_code[retire_i.queue_id] = retire_error ? retire_i.status : StatusMemoryError;
    end
    if (write_rsp_taken && wr_rsp_i.error) begin
      fail[write_head.queue_id]      = 1'b1;
      fail_code[write_head.queue_id] = StatusMemoryError;
    end
    if (barrier_fail_valid) begin
      fail[barrier_fail_queue]      = 1'b1;
      fail_code[barrier_fail_queue] = barrier_fail_code;
    end
    if (fetch_fail_valid) begin
      fail[fetch_fail_queue]      = 1'b1;
      fail_code[fetch_fail_queue] = fetch_fail_code;
    end
  end

  // Give the table's doorbell and abort entries priority over the round-robin
  // sources, so a doorbell entry reaches opw_csr 3 cycles after the doorbell
  // as the error log bound needs. The other sources cannot starve, because
  // these entries come from one AXI4-Lite write at a time.
  localparam int unsigned NumOtherSources = NumLogSources - 1;

  err_event_t                               other_event;
  logic                                     other_valid;
  logic                                     other_held_q;
  logic                                     table_first;
  logic       [$clog2(NumOtherSources)-1:0] other_index_unused;

  opw_rr_arb #(
      .T(err_event_t),
      .N(NumOtherSources)
  ) u_log_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i (log_event[NumLogSources-1:1]),
      .req_valid_i(log_valid[NumLogSources-1:1]),
      .req_ready_o(log_ready[NumLogSources-1:1]),
      .out_data_o (other_event),
      .out_valid_o(other_valid),
      .out_ready_i(err_event_ready_i && !table_first),
      .out_index_o(other_index_unused)
  );

  // A stalled entry of the other sources keeps the port until it is taken
  assign table_first       = log_valid[0] && !other_held_q;
  assign log_ready[0]      = table_first && err_event_ready_i;
  assign err_event_o       = table_first ? log_event[0] : other_event;
  assign err_event_valid_o = table_first || other_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_held_q <= 1'b0;
    end else begin
      other_held_q <= other_valid && !table_first && !err_event_ready_i;
    end
  end

  // ===========================================================================
  // Events and busy
  // ===========================================================================

  assign perf_o.launched = launch_done_valid;
  assign perf_o.retired = 2'(retire_taken) + 2'(barrier_end_valid);
  assign perf_o.rd_beat = 1'b0;
  assign perf_o.wr_beat = 1'b0;
  assign perf_o.doorbell = doorbell_taken;

  assign busy_o = |queue_busy || fetch_busy || release_busy || barrier_busy || launch_busy_valid
                || write_head_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));

  write_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && wr_req_ready_i |-> write_in_ready);

  write_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> write_count != '0);

  log_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_event_valid_o && !err_event_ready_i |=> err_event_valid_o && $stable(
      err_event_o
  ));

  buffer_read_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(launch_read && barrier_read));

  launch_while_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    launch_valid_o |-> state[launch_o.queue_id] == QueueActive);

  barrier_start_while_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    barrier_start |-> state[launch_done_queue] == QueueActive);

  // Only a queue error of the same cycle meets a pick, so the queue is no
  // longer active when the data stage cancels the packet.
  recalled_pick_fails :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    launch_pick_valid && recall[launch_pick_queue] |->
      fail[launch_pick_queue] || (door_fail_i && door_queue_i == launch_pick_queue));

  record_log_behind_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_log_valid_q |-> retire_log_valid_q && !retire_ready_o);
`endif

endmodule
