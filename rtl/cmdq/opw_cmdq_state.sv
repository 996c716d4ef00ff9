// =============================================================================
// opw_cmdq_state.sv : Per-queue state, counters and abort notes
// =============================================================================

module opw_cmdq_state
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg,
    localparam int unsigned NumQueues = Cfg.NumQueues,
    localparam int unsigned CountWidth = 6,
    localparam int unsigned CodeWidth = 4
) (
    input logic clk_i,
    input logic rst_sync_ni,

    // table contents
    output queue_state_e [NumQueues-1:0]                 state_o,
    output logic         [NumQueues-1:0][ CodeWidth-1:0] code_o,
    output logic         [NumQueues-1:0][CountWidth-1:0] jobs_o,
    output logic         [NumQueues-1:0][CountWidth-1:0] held_o,
    output logic         [NumQueues-1:0]                 drained_o,
    output logic         [NumQueues-1:0]                 ahead_o,
    output logic         [NumQueues-1:0]                 in_flight_o,
    output logic         [NumQueues-1:0]                 held_packet_o,
    output logic         [NumQueues-1:0]                 launching_o,
    output logic         [NumQueues-1:0]                 barrier_wait_o,
    output logic         [NumQueues-1:0]                 backoff_o,
    output logic         [NumQueues-1:0]                 read_dirty_o,
    output logic         [NumQueues-1:0]                 hold_ok_o,
    output logic         [NumQueues-1:0]                 held_barrier_o,
    output logic         [NumQueues-1:0]                 aborted_o,
    output logic         [NumQueues-1:0]                 busy_o,

    // doorbell check and register requests
    input logic      door_write_i,
    input logic      door_fail_i,
    input queue_id_t door_queue_i,
    input queue_id_t qreg_queue_i,
    input logic      qreg_abort_i,
    input logic      qreg_enable_i,
    input logic      qreg_disable_i,

    // fetch events
    input queue_id_t fetch_issue_queue_i,
    input logic      fetch_issue_valid_i,
    input queue_id_t fetch_done_queue_i,
    input logic      fetch_done_valid_i,
    input logic      fetch_done_owned_i,
    input logic      fetch_done_invalid_i,
    input logic      fetch_done_barrier_bit_i,
    input logic      fetch_done_barrier_packet_i,
    input queue_id_t backoff_done_queue_i,
    input logic      backoff_done_valid_i,

    // launch events, with the write index of the launching queue
    input  queue_id_t launch_pick_queue_i,
    input  logic      launch_pick_valid_i,
    input  queue_id_t launch_done_queue_i,
    input  logic      launch_done_valid_i,
    input  logic      launch_done_barrier_i,
    input  index_t    launch_done_index_i,
    input  index_t    launch_write_index_i,
    output index_t    launch_done_next_o,
    input  queue_id_t launch_drop_queue_i,
    input  logic      launch_drop_valid_i,
    input  queue_id_t barrier_end_queue_i,
    input  logic      barrier_end_valid_i,

    // release events, with the read index of the acknowledged queue
    input  queue_id_t header_ack_queue_i,
    input  logic      header_ack_valid_i,
    input  logic      header_ack_ok_i,
    input  index_t    header_ack_index_i,
    output logic      header_ack_write_o,
    output index_t    header_ack_next_o,
    input  queue_id_t read_issue_queue_i,
    input  logic      read_issue_valid_i,
    input  queue_id_t read_ack_queue_i,
    input  logic      read_ack_valid_i,

    // queues entering the error state elsewhere
    input logic    [NumQueues-1:0] fail_i,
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

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // ===========================================================================
  // Types and state
  // ===========================================================================

  typedef enum logic [1:0] {
    BufferEmpty     = 2'd0,
    BufferHeld      = 2'd1,
    BufferLaunching = 2'd2,
    BufferBarrier   = 2'd3
  } buffer_state_e;

  // Every status code fits in four bits, so only those are kept per queue
  typedef logic [CodeWidth-1:0] code_t;

  queue_state_e  [NumQueues-1:0]                 state_q;
  code_t         [NumQueues-1:0]                 code_q;
  logic          [NumQueues-1:0]                 ahead_q;
  logic          [NumQueues-1:0]                 in_flight_q;
  buffer_state_e [NumQueues-1:0]                 buffer_q;
  logic          [NumQueues-1:0]                 barrier_bit_q;
  logic          [NumQueues-1:0]                 barrier_kind_q;
  logic          [NumQueues-1:0]                 backoff_q;
  logic          [NumQueues-1:0][CountWidth-1:0] jobs_q;
  logic          [NumQueues-1:0][CountWidth-1:0] held_q;
  logic          [NumQueues-1:0][CountWidth-1:0] releases_q;
  logic          [NumQueues-1:0]                 read_dirty_q;
  logic          [NumQueues-1:0][CountWidth-1:0] read_writes_q;
  logic          [NumQueues-1:0]                 abort_note_q;

  assign launch_done_next_o = launch_done_index_i + 1'b1;
  assign header_ack_write_o = header_ack_valid_i && header_ack_ok_i;
  assign header_ack_next_o  = header_ack_index_i + 1'b1;

  // ===========================================================================
  // Abort notes to opw_sched
  // ===========================================================================

  // The note of a queue waits while a packet of that queue sits in the launch
  // stages, so opw_sched always sees the launch before the abort.
  logic      [NumQueues-1:0] abort_ready_mask;
  logic                      abort_found;
  queue_id_t                 abort_pick;
  logic                      abort_taken;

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

  assign abort_taken = (!abort_valid_q || abort_ready_i) && abort_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_q <= 1'b0;
      abort_queue_q <= '0;
      abort_code_q  <= StatusQueueError;
    end else begin
      if (abort_valid_q && abort_ready_i) begin
        abort_valid_q <= 1'b0;
      end
      if (abort_taken) begin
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
  // Counters
  // ===========================================================================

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

  // ===========================================================================
  // Packets dropped by a state change
  // ===========================================================================

  // A queue that leaves the active state drops its held packet, one that
  // returns in the same cycle and one in the launch stages, which the launch
  // stage drops too. Only a packet that launches in that cycle goes on.
  logic [NumQueues-1:0] discard;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      discard[q] = buffer_q[q] == BufferHeld
                 || (buffer_q[q] == BufferLaunching
                     && !(launch_done_valid_i && launch_done_queue_i == queue_id_t'(q)))
                 || (fetch_done_valid_i && fetch_done_owned_i
                     && fetch_done_queue_i == queue_id_t'(q));
    end
  end

  // ===========================================================================
  // Table update
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= '{default: QueueDisabled};
      code_q         <= '{default: code_t'(StatusOk)};
      ahead_q        <= '0;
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
        ahead_q[launch_done_queue_i]  <= launch_done_next_o != launch_write_index_i;
      end
      if (barrier_end_valid_i) begin
        buffer_q[barrier_end_queue_i] <= BufferEmpty;
      end

      // A recalled packet is still in the packet buffer
      if (launch_drop_valid_i && buffer_q[launch_drop_queue_i] == BufferLaunching) begin
        buffer_q[launch_drop_queue_i] <= (state_q[launch_drop_queue_i] == QueueActive)
                                       ? BufferHeld : BufferEmpty;
      end

      // A doorbell write index is past the fetch index of its queue
      if (door_write_i) begin
        ahead_q[door_queue_i] <= 1'b1;
      end

      jobs_q        <= jobs_next;
      releases_q    <= releases_next;
      read_writes_q <= read_writes_next;

      // HELD is signed, because the RESUME of a suspended packet can retire
      // before that packet's own retire arrives. Only a RESUME that completes
      // OK ends the suspended work, since any other outcome can be resumed
      // again from the same continuation.
      if (retire_valid_i) begin
        if (!retire_i.resume && retire_i.status == StatusSuspended) begin
          held_q[retire_i.queue_id] <= held_q[retire_i.queue_id] + 1'b1;
        end
        if (retire_i.resume && retire_i.status == StatusOk) begin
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
          if (discard[q]) begin
            buffer_q[q] <= BufferEmpty;
          end
        end
      end
      if (door_fail_i) begin
        state_q[door_queue_i]      <= QueueError;
        code_q[door_queue_i]       <= code_t'(StatusBadDoorbell);
        abort_note_q[door_queue_i] <= 1'b1;
        if (discard[door_queue_i]) begin
          buffer_q[door_queue_i] <= BufferEmpty;
        end
      end
      if (abort_taken) begin
        abort_note_q[abort_pick] <= 1'b0;
      end

      // queue context writes
      if (qreg_abort_i) begin
        state_q[qreg_queue_i]      <= QueueError;
        code_q[qreg_queue_i]       <= code_t'(StatusAborted);
        abort_note_q[qreg_queue_i] <= 1'b1;
        if (discard[qreg_queue_i]) begin
          buffer_q[qreg_queue_i] <= BufferEmpty;
        end
      end
      if (qreg_enable_i) begin
        state_q[qreg_queue_i]   <= QueueActive;
        code_q[qreg_queue_i]    <= code_t'(StatusOk);
        ahead_q[qreg_queue_i]   <= 1'b0;
        held_q[qreg_queue_i]    <= '0;
        backoff_q[qreg_queue_i] <= 1'b0;
      end
      if (qreg_disable_i) begin
        state_q[qreg_queue_i] <= QueueDisabled;
        code_q[qreg_queue_i]  <= code_t'(StatusOk);
        if (discard[qreg_queue_i]) begin
          buffer_q[qreg_queue_i] <= BufferEmpty;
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
      hold_ok_o[q]      = !barrier_bit_q[q]
                        || (jobs_q[q] == '0 && (held_q[q] == '0 || held_q[q][CountWidth-1]));
      aborted_o[q] = code_q[q] == code_t'(StatusAborted);
      busy_o[q]         = in_flight_q[q] || jobs_q[q] != '0 || releases_q[q] != '0
                        || read_dirty_q[q] || read_writes_q[q] != '0;
      drained_o[q]      = !in_flight_q[q] && buffer_q[q] != BufferLaunching
                        && releases_q[q] == '0 && !read_dirty_q[q]
                        && read_writes_q[q] == '0 && !abort_note_q[q];
    end
  end

  assign state_o        = state_q;
  assign code_o         = code_q;
  assign jobs_o         = jobs_q;
  assign held_o         = held_q;
  assign ahead_o        = ahead_q;
  assign held_barrier_o = barrier_kind_q;
  assign in_flight_o    = in_flight_q;
  assign backoff_o      = backoff_q;
  assign read_dirty_o   = read_dirty_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  abort_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_valid_o && !abort_ready_i |=> abort_valid_o && $stable(
      abort_queue_o
  ));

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

  door_write_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    door_write_i || door_fail_i |-> state_q[door_queue_i] == QueueActive);

  drop_from_launching :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    launch_drop_valid_i |-> buffer_q[launch_drop_queue_i] != BufferHeld
                            && !(launch_done_valid_i && launch_done_queue_i == launch_drop_queue_i));

  // The launch stage picks nothing of a queue with a register request held,
  // so the packet that a disable discards never launches.
  disable_apart_from_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qreg_disable_i |-> !(launch_pick_valid_i && launch_pick_queue_i == qreg_queue_i));

  for (genvar q = 0; q < NumQueues; q++) begin : gen_buffer_checks
    held_while_active :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      buffer_q[q] == BufferHeld |-> state_q[q] == QueueActive);
  end

  enable_from_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qreg_enable_i |-> state_q[qreg_queue_i] == QueueDisabled);
`endif

endmodule
