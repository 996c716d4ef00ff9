// =============================================================================
// opw_cmdq_barrier.sv : Barrier packet signal polling and completion
// =============================================================================

module opw_cmdq_barrier
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg,
    localparam int unsigned NumQueues = Cfg.NumQueues
) (
    input logic        clk_i,
    input logic        rst_sync_ni,
    input logic [31:0] poll_interval_i,

    input queue_state_e [NumQueues-1:0] state_i,
    input logic         [NumQueues-1:0] aborted_i,
    input logic         [NumQueues-1:0] abort_pending_i,

    // start from the launch stage
    input queue_id_t       start_queue_i,
    input logic            start_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input barrier_packet_t start_packet_i, // header kind and null addresses only
    /* verilator lint_on UNUSEDSIGNAL */

    // packet buffer read, granted when the launch stage does not read
    output logic      buffer_read_o,
    output queue_id_t buffer_queue_o,
    input  logic      buffer_grant_i,
    input  beat_t     buffer_data_i,
    input  index_t    buffer_index_i,
    input  pasid_t    buffer_pasid_i,

    // opw_rd signal client
    output rd_ctrl_req_t signal_req_o,
    output logic         signal_req_valid_o,
    input  logic         signal_req_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_ctrl_rsp_t signal_rsp_i,        // the signal is the first 8 bytes of the beat
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         signal_rsp_valid_i,
    output logic         signal_rsp_ready_o,

    // completion record writes and their acknowledgement
    output wr_ctrl_req_t record_o,
    output logic         record_valid_o,
    input  logic         record_ready_i,
    input  queue_id_t    record_ack_queue_i,
    input  logic         record_ack_valid_i,

    input logic signal_note_i,

    // table events
    output queue_id_t end_queue_o,
    output logic      end_valid_o,
    output queue_id_t fail_queue_o,
    output logic      fail_valid_o,
    output status_e   fail_code_o,

    output err_event_t err_event_o,
    output logic       err_event_valid_o,
    input  logic       err_event_ready_i,
    output logic       busy_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned NumSignals = 5;
  localparam int unsigned SignalWidth = $clog2(NumSignals);
  localparam int unsigned QueueSelWidth = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned FlightDepth = 2;
  localparam int unsigned FlightCountWidth = $clog2(FlightDepth + 1);
  localparam int unsigned CodeWidth = 4;

  typedef logic [CodeWidth-1:0] code_t;

  typedef logic [NumSignals-1:0] signal_mask_t;

  typedef struct packed {
    queue_id_t              queue_id;
    logic [SignalWidth-1:0] signal;
    index_t                 index;
    addr_t                  addr;
  } flight_t;

  // ===========================================================================
  // Per-queue state
  // ===========================================================================

  logic         [NumQueues-1:0] wait_q;
  logic         [NumQueues-1:0] any_q;  // BARRIER_OR
  signal_mask_t [NumQueues-1:0] live_q;  // non-null signals
  signal_mask_t [NumQueues-1:0] zero_q;  // read zero in this round
  signal_mask_t [NumQueues-1:0] remain_q;  // still to read in this round
  logic         [NumQueues-1:0] due_q;
  logic         [NumQueues-1:0] reading_q;
  logic         [NumQueues-1:0] done_q;
  logic         [NumQueues-1:0] writing_q;
  code_t        [NumQueues-1:0] status_q;

  // ===========================================================================
  // Poll timer
  // ===========================================================================

  logic         [         31:0] poll_count_q;
  logic                         poll_tick;

  assign poll_tick = poll_count_q >= poll_interval_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poll_count_q <= '0;
    end else if (poll_tick) begin
      poll_count_q <= '0;
    end else begin
      poll_count_q <= poll_count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Selection
  // ===========================================================================

  logic                                pick_valid_q;
  logic                                pick_record_q;
  queue_id_t                           pick_queue_q;
  logic         [     SignalWidth-1:0] pick_signal_q;
  logic                                stage_valid_q;
  logic                                stage_record_q;
  queue_id_t                           stage_queue_q;
  logic         [     SignalWidth-1:0] stage_signal_q;
  logic                                request_valid_q;
  rd_ctrl_req_t                        request_q;
  flight_t                             request_flight_q;
  logic                                record_valid_q;
  wr_ctrl_req_t                        record_q;
  logic         [FlightCountWidth-1:0] flight_count;

  logic         [       NumQueues-1:0] read_ready;
  logic         [       NumQueues-1:0] record_ready;
  logic                                read_arb_valid;
  logic                                record_arb_valid;
  logic         [   QueueSelWidth-1:0] read_arb_index;
  logic         [   QueueSelWidth-1:0] record_arb_index;
  logic         [       NumQueues-1:0] read_arb_ready_unused;
  logic         [       NumQueues-1:0] record_arb_ready_unused;
  logic                                read_arb_data_unused;
  logic                                record_arb_data_unused;
  logic                                can_read;
  logic                                can_record;
  logic                                pick_read;
  logic                                pick_record;
  logic                                stage_free;
  logic         [     SignalWidth-1:0] first_signal;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      read_ready[q]   = wait_q[q] && !done_q[q] && !reading_q[q] && remain_q[q] != '0
                      && state_i[q] == QueueActive;
      record_ready[q] = wait_q[q] && done_q[q] && !writing_q[q] && !reading_q[q];
    end
  end

  // Picks are held in a register until the buffer port is free, so the launch
  // arbiter that owns the port does not reach the barrier tables in one cycle.
  assign can_record = !pick_valid_q;
  assign can_read   = !pick_valid_q && !(|record_ready);

  opw_rr_arb #(
      .T(logic),
      .N(NumQueues)
  ) u_record_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i ('0),
      .req_valid_i(record_ready & {NumQueues{can_record}}),
      .req_ready_o(record_arb_ready_unused),
      .out_data_o (record_arb_data_unused),
      .out_valid_o(record_arb_valid),
      .out_ready_i(can_record),
      .out_index_o(record_arb_index)
  );

  opw_rr_arb #(
      .T(logic),
      .N(NumQueues)
  ) u_read_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i ('0),
      .req_valid_i(read_ready & {NumQueues{can_read}}),
      .req_ready_o(read_arb_ready_unused),
      .out_data_o (read_arb_data_unused),
      .out_valid_o(read_arb_valid),
      .out_ready_i(can_read),
      .out_index_o(read_arb_index)
  );

  assign pick_record = record_arb_valid && can_record;
  assign pick_read   = read_arb_valid && can_read;

  always_comb begin
    first_signal = '0;
    for (int s = NumSignals - 1; s >= 0; s--) begin
      if (remain_q[read_arb_index][s]) first_signal = SignalWidth'(s);
    end
  end

  // The data stage loads the record or request register one cycle after the read
  assign stage_free = pick_record_q ? (!record_valid_q || record_ready_i)
                    : (!request_valid_q || signal_req_ready_i)
                      && 32'(flight_count) + 32'(request_valid_q) < FlightDepth;

  assign buffer_read_o = pick_valid_q && buffer_grant_i && !stage_valid_q && stage_free;
  assign buffer_queue_o = pick_queue_q;

  // ===========================================================================
  // Data stage, signal request and completion record
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  barrier_packet_t packet;
  /* verilator lint_on UNUSEDSIGNAL */
  completion_t     record;
  logic            request_taken;

  assign packet        = barrier_packet_t'(buffer_data_i);
  assign request_taken = request_valid_q && signal_req_ready_i;

  always_comb begin
    record              = '0;
    record.signal       = signal_value(status_e'(16'(status_q[stage_queue_q])));
    record.status       = status_e'(16'(status_q[stage_queue_q]));
    record.queue_id     = 16'(stage_queue_q);
    record.packet_index = buffer_index_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q     <= 1'b0;
      pick_record_q    <= 1'b0;
      pick_queue_q     <= '0;
      pick_signal_q    <= '0;
      stage_valid_q    <= 1'b0;
      stage_record_q   <= 1'b0;
      stage_queue_q    <= '0;
      stage_signal_q   <= '0;
      request_valid_q  <= 1'b0;
      request_q        <= '0;
      request_flight_q <= '0;
      record_valid_q   <= 1'b0;
      record_q         <= '0;
    end else begin
      if (request_taken) begin
        request_valid_q <= 1'b0;
      end
      if (record_ready_i) begin
        record_valid_q <= 1'b0;
      end
      if (stage_valid_q && stage_record_q) begin
        record_valid_q     <= 1'b1;
        record_q.addr      <= packet.completion_addr;
        record_q.data      <= beat_t'(record);
        record_q.strb      <= '1;
        record_q.pasid     <= buffer_pasid_i;
        record_q.job       <= '0;
        record_q.job_write <= 1'b0;
        record_q.tag       <= stage_queue_q;
      end
      if (stage_valid_q && !stage_record_q) begin
        request_valid_q           <= 1'b1;
        request_q.addr            <= packet.signal_addr[stage_signal_q];
        request_q.beats           <= 5'd1;
        request_q.pasid           <= buffer_pasid_i;
        request_q.job             <= '0;
        request_q.tag             <= stage_queue_q;
        request_flight_q.queue_id <= stage_queue_q;
        request_flight_q.signal   <= stage_signal_q;
        request_flight_q.index    <= buffer_index_i;
        request_flight_q.addr     <= packet.signal_addr[stage_signal_q];
      end
      if (buffer_read_o) begin
        pick_valid_q <= 1'b0;
      end
      if (pick_record || pick_read) begin
        pick_valid_q  <= 1'b1;
        pick_record_q <= pick_record;
        pick_queue_q  <= pick_record ? queue_id_t'(record_arb_index) : queue_id_t'(read_arb_index);
        pick_signal_q <= first_signal;
      end
      stage_valid_q <= buffer_read_o;
      if (buffer_read_o) begin
        stage_record_q <= pick_record_q;
        stage_queue_q  <= pick_queue_q;
        stage_signal_q <= pick_signal_q;
      end
    end
  end

  assign signal_req_o       = request_q;
  assign signal_req_valid_o = request_valid_q;
  assign record_o           = record_q;
  assign record_valid_o     = record_valid_q;

  // ===========================================================================
  // Signal values
  // ===========================================================================

  flight_t flight_head;
  logic    flight_valid;
  logic    flight_in_ready;
  logic    response_taken;
  logic    log_valid_q;
  err_event_t log_q;
  logic    log_free;
  logic [63:0] value;
  logic    value_failed;
  signal_mask_t zero_next;
  logic    round_done;
  logic    satisfied;
  logic    head_live;
  logic    head_open;

  opw_fifo #(
      .T    (flight_t),
      .Depth(FlightDepth)
  ) u_flight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (request_flight_q),
      .in_valid_i (request_taken),
      .in_ready_o (flight_in_ready),
      .out_data_o (flight_head),
      .out_valid_o(flight_valid),
      .out_ready_i(response_taken),
      .count_o    (flight_count)
  );

  assign log_free = !log_valid_q || err_event_ready_i;
  assign signal_rsp_ready_o = flight_valid && log_free;
  assign response_taken = signal_rsp_valid_i && signal_rsp_ready_o;

  assign value = signal_rsp_i.data[63:0];
  assign value_failed = signal_rsp_i.error || value[63];
  assign zero_next    = zero_q[flight_head.queue_id]
                      | (signal_mask_t'(value == '0) << flight_head.signal);
  assign round_done = remain_q[flight_head.queue_id] == '0;
  assign satisfied    = any_q[flight_head.queue_id] ? zero_next != '0
                                                 : zero_next == live_q[flight_head.queue_id];

  // A read that returns once its queue has left the active state, or while
  // an abort of the queue is being applied, decides nothing. The barrier then
  // ends with the queue, so an abort is never overtaken by its own barrier.
  // An abort takes effect one cycle after it is first pending at the earliest,
  // so the registered copy covers every cycle in which it can take effect.
  logic [NumQueues-1:0] abort_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_seen_q <= '0;
    end else begin
      abort_seen_q <= abort_pending_i;
    end
  end

  // The outcome of a read is kept only for an open barrier with no abort
  // pending. The queue state is left to the ended-queue branch below, so it
  // stays off the update of the barrier tables.
  assign head_open = !done_q[flight_head.queue_id] && !abort_seen_q[flight_head.queue_id];
  assign head_live = state_i[flight_head.queue_id] == QueueActive
                   && !abort_seen_q[flight_head.queue_id];

  // A failing read ends the barrier at once, because one negative signal
  // decides the outcome whatever the others read.
  assign fail_valid_o = response_taken && value_failed && head_live;
  assign fail_queue_o = flight_head.queue_id;
  assign fail_code_o = signal_rsp_i.error ? StatusMemoryError : StatusBarrierFailed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_q       <= '0;
    end else begin
      if (err_event_ready_i) begin
        log_valid_q <= 1'b0;
      end
      if (fail_valid_o) begin
        log_valid_q <= 1'b1;
      end
      // A response is taken only while the log is free, so the entry loads
      // with every response and the fail term drives just the valid flop.
      if (response_taken) begin
        log_q.queue_id     <= flight_head.queue_id;
        log_q.packet_index <= flight_head.index;
        log_q.code         <= fail_code_o;
        log_q.addr         <= flight_head.addr;
      end
    end
  end

  assign err_event_o       = log_q;
  assign err_event_valid_o = log_valid_q;

  // ===========================================================================
  // State update
  // ===========================================================================

  signal_mask_t start_live;

  always_comb begin
    for (int s = 0; s < NumSignals; s++) begin
      start_live[s] = start_packet_i.signal_addr[s] != '0;
    end
  end

  assign end_valid_o = record_ack_valid_i;
  assign end_queue_o = record_ack_queue_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q    <= '0;
      any_q     <= '0;
      live_q    <= '0;
      zero_q    <= '0;
      remain_q  <= '0;
      due_q     <= '0;
      reading_q <= '0;
      done_q    <= '0;
      writing_q <= '0;
      status_q  <= '{default: code_t'(StatusOk)};
    end else begin
      // A completion record written anywhere may be a signal of any waiting
      // barrier, so every waiting barrier is read again rather than searching
      // the signal addresses.
      if (poll_tick || signal_note_i || record_ack_valid_i) begin
        due_q <= wait_q;
      end

      for (int q = 0; q < NumQueues; q++) begin
        // new round
        if (wait_q[q] && due_q[q] && !done_q[q] && !reading_q[q] && remain_q[q] == '0
            && !(response_taken && flight_head.queue_id == queue_id_t'(q))) begin
          remain_q[q] <= live_q[q];
          zero_q[q]   <= '0;
          due_q[q]    <= 1'b0;
        end
      end

      if (pick_read) begin
        remain_q[read_arb_index][first_signal] <= 1'b0;
        reading_q[read_arb_index]              <= 1'b1;
      end
      if (pick_record) begin
        writing_q[record_arb_index] <= 1'b1;
      end

      if (response_taken) begin
        reading_q[flight_head.queue_id] <= 1'b0;
        zero_q[flight_head.queue_id]    <= zero_next;
        if (head_open && value_failed) begin
          done_q[flight_head.queue_id] <= 1'b1;
          status_q[flight_head.queue_id] <= signal_rsp_i.error ? code_t'(StatusMemoryError)
                                                            : code_t'(StatusBarrierFailed);
        end else if (head_open && round_done && satisfied) begin
          done_q[flight_head.queue_id]   <= 1'b1;
          status_q[flight_head.queue_id] <= code_t'(StatusOk);
        end
      end

      // A queue ended from elsewhere ends its barrier, also with a read in
      // flight, and overrides the outcome of a read taken in the same cycle.
      for (int q = 0; q < NumQueues; q++) begin
        if (wait_q[q] && !done_q[q] && state_i[q] != QueueActive) begin
          done_q[q]   <= 1'b1;
          status_q[q] <= aborted_i[q] ? code_t'(StatusAborted) : code_t'(StatusQueueError);
        end
      end

      if (record_ack_valid_i) begin
        wait_q[record_ack_queue_i]    <= 1'b0;
        done_q[record_ack_queue_i]    <= 1'b0;
        writing_q[record_ack_queue_i] <= 1'b0;
        remain_q[record_ack_queue_i]  <= '0;
        due_q[record_ack_queue_i]     <= 1'b0;
      end

      // a barrier with no signal completes at once
      if (start_valid_i) begin
        wait_q[start_queue_i]    <= 1'b1;
        any_q[start_queue_i]     <= start_packet_i.header.kind == PktBarrierOr;
        live_q[start_queue_i]    <= start_live;
        zero_q[start_queue_i]    <= '0;
        remain_q[start_queue_i]  <= start_live;
        due_q[start_queue_i]     <= 1'b0;
        reading_q[start_queue_i] <= 1'b0;
        done_q[start_queue_i]    <= start_live == '0;
        writing_q[start_queue_i] <= 1'b0;
        status_q[start_queue_i]  <= code_t'(StatusOk);
      end
    end
  end

  assign busy_o = |wait_q || pick_valid_q || stage_valid_q || request_valid_q || record_valid_q || flight_valid
                || log_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    signal_req_valid_o && !signal_req_ready_i |=> signal_req_valid_o && $stable(
      signal_req_o
  ));

  record_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid_o && !record_ready_i |=> record_valid_o && $stable(
      record_o
  ));

  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) signal_rsp_valid_i |-> flight_count != '0);

  flight_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_taken |-> flight_in_ready);

  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_i |-> !wait_q[start_queue_i]);

  ack_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_ack_valid_i |-> writing_q[record_ack_queue_i]);
`endif

endmodule
