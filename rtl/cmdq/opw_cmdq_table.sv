// =============================================================================
// opw_cmdq_table.sv : Queue table of access, state and index units
// =============================================================================

module opw_cmdq_table
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg,
    localparam int unsigned NumQueues = Cfg.NumQueues,
    localparam int unsigned CountWidth = 6,
    localparam int unsigned CodeWidth = 4
) (
    input logic clk_i,
    input logic rst_sync_ni,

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
    output logic         [NumQueues-1:0] abort_pending_o,
    output logic                         stop_pending_o,
    output queue_id_t                    stop_queue_o,
    output logic                         door_fail_o,
    output queue_id_t                    door_queue_o,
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
    input queue_id_t launch_drop_queue_i,
    input logic      launch_drop_valid_i,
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
  // Unit links
  // ===========================================================================

  logic      [NumQueues-1:0][ CodeWidth-1:0] code;
  logic      [NumQueues-1:0][CountWidth-1:0] jobs;
  logic      [NumQueues-1:0][CountWidth-1:0] held;
  logic      [NumQueues-1:0]                 drained;

  queue_id_t                                 index_queue;
  index_t                                    index_write;
  index_t                                    index_fetch;
  index_t                                    index_read;
  logic                                      write_index_we;
  queue_id_t                                 write_index_waddr;
  index_t                                    write_index_wdata;
  logic                                      fetch_index_we;
  logic                                      read_index_we;
  queue_id_t                                 qreg_queue;
  index_t                                    qreg_wdata;
  index_t                                    launch_write_index;
  index_t                                    launch_done_next;
  logic                                      header_ack_write;
  index_t                                    header_ack_next;

  logic                                      door_write;
  logic                                      door_fail;
  queue_id_t                                 door_queue;
  logic                                      qreg_abort;
  logic                                      qreg_enable;
  logic                                      qreg_disable;

  // ===========================================================================
  // Doorbells and queue registers
  // ===========================================================================

  opw_cmdq_access #(
      .Cfg(Cfg)
  ) u_access (
      .clk_i                (clk_i),
      .rst_sync_ni          (rst_sync_ni),
      .doorbell_i           (doorbell_i),
      .doorbell_valid_i     (doorbell_valid_i),
      .doorbell_ready_o     (doorbell_ready_o),
      .doorbell_taken_o     (doorbell_taken_o),
      .qreg_req_i           (qreg_req_i),
      .qreg_req_valid_i     (qreg_req_valid_i),
      .qreg_req_ready_o     (qreg_req_ready_o),
      .qreg_rsp_o           (qreg_rsp_o),
      .qreg_rsp_valid_o     (qreg_rsp_valid_o),
      .err_event_o          (err_event_o),
      .err_event_valid_o    (err_event_valid_o),
      .err_event_ready_i    (err_event_ready_i),
      .fetch_ctx_queue_i    (fetch_ctx_queue_i),
      .fetch_ctx_read_i     (fetch_ctx_read_i),
      .fetch_base_o         (fetch_base_o),
      .fetch_size_log2_o    (fetch_size_log2_o),
      .fetch_pasid_o        (fetch_pasid_o),
      .writeback_ctx_queue_i(writeback_ctx_queue_i),
      .writeback_ctx_read_i (writeback_ctx_read_i),
      .writeback_ctx_grant_o(writeback_ctx_grant_o),
      .writeback_addr_o     (writeback_addr_o),
      .writeback_pasid_o    (writeback_pasid_o),
      .state_i              (state_o),
      .code_i               (code),
      .jobs_i               (jobs),
      .held_i               (held),
      .drained_i            (drained),
      .index_queue_o        (index_queue),
      .index_write_i        (index_write),
      .index_fetch_i        (index_fetch),
      .index_read_i         (index_read),
      .write_index_we_o     (write_index_we),
      .write_index_waddr_o  (write_index_waddr),
      .write_index_wdata_o  (write_index_wdata),
      .fetch_index_we_o     (fetch_index_we),
      .read_index_we_o      (read_index_we),
      .qreg_queue_o         (qreg_queue),
      .qreg_wdata_o         (qreg_wdata),
      .door_write_o         (door_write),
      .door_fail_o          (door_fail),
      .door_queue_o         (door_queue),
      .qreg_abort_o         (qreg_abort),
      .qreg_enable_o        (qreg_enable),
      .qreg_disable_o       (qreg_disable),
      .disable_pending_o    (disable_pending_o),
      .abort_pending_o      (abort_pending_o),
      .stop_pending_o       (stop_pending_o)
  );

  assign stop_queue_o = qreg_queue;
  assign door_fail_o  = door_fail;
  assign door_queue_o = door_queue;

  // ===========================================================================
  // Queue state
  // ===========================================================================

  opw_cmdq_state #(
      .Cfg(Cfg)
  ) u_state (
      .clk_i                      (clk_i),
      .rst_sync_ni                (rst_sync_ni),
      .state_o                    (state_o),
      .code_o                     (code),
      .jobs_o                     (jobs),
      .held_o                     (held),
      .drained_o                  (drained),
      .ahead_o                    (ahead_o),
      .in_flight_o                (in_flight_o),
      .held_packet_o              (held_packet_o),
      .launching_o                (launching_o),
      .barrier_wait_o             (barrier_wait_o),
      .backoff_o                  (backoff_o),
      .read_dirty_o               (read_dirty_o),
      .hold_ok_o                  (hold_ok_o),
      .held_barrier_o             (held_barrier_o),
      .aborted_o                  (aborted_o),
      .busy_o                     (busy_o),
      .door_write_i               (door_write),
      .door_fail_i                (door_fail),
      .door_queue_i               (door_queue),
      .qreg_queue_i               (qreg_queue),
      .qreg_abort_i               (qreg_abort),
      .qreg_enable_i              (qreg_enable),
      .qreg_disable_i             (qreg_disable),
      .fetch_issue_queue_i        (fetch_issue_queue_i),
      .fetch_issue_valid_i        (fetch_issue_valid_i),
      .fetch_done_queue_i         (fetch_done_queue_i),
      .fetch_done_valid_i         (fetch_done_valid_i),
      .fetch_done_owned_i         (fetch_done_owned_i),
      .fetch_done_invalid_i       (fetch_done_invalid_i),
      .fetch_done_barrier_bit_i   (fetch_done_barrier_bit_i),
      .fetch_done_barrier_packet_i(fetch_done_barrier_packet_i),
      .backoff_done_queue_i       (backoff_done_queue_i),
      .backoff_done_valid_i       (backoff_done_valid_i),
      .launch_pick_queue_i        (launch_pick_queue_i),
      .launch_pick_valid_i        (launch_pick_valid_i),
      .launch_done_queue_i        (launch_done_queue_i),
      .launch_done_valid_i        (launch_done_valid_i),
      .launch_done_barrier_i      (launch_done_barrier_i),
      .launch_done_index_i        (launch_done_index_i),
      .launch_drop_queue_i        (launch_drop_queue_i),
      .launch_drop_valid_i        (launch_drop_valid_i),
      .launch_write_index_i       (launch_write_index),
      .launch_done_next_o         (launch_done_next),
      .barrier_end_queue_i        (barrier_end_queue_i),
      .barrier_end_valid_i        (barrier_end_valid_i),
      .header_ack_queue_i         (header_ack_queue_i),
      .header_ack_valid_i         (header_ack_valid_i),
      .header_ack_ok_i            (header_ack_ok_i),
      .header_ack_index_i         (header_ack_index_o),
      .header_ack_write_o         (header_ack_write),
      .header_ack_next_o          (header_ack_next),
      .read_issue_queue_i         (read_issue_queue_i),
      .read_issue_valid_i         (read_issue_valid_i),
      .read_ack_queue_i           (read_ack_queue_i),
      .read_ack_valid_i           (read_ack_valid_i),
      .fail_i                     (fail_i),
      .fail_code_i                (fail_code_i),
      .retire_i                   (retire_i),
      .retire_valid_i             (retire_valid_i),
      .abort_queue_o              (abort_queue_o),
      .abort_code_o               (abort_code_o),
      .abort_valid_o              (abort_valid_o),
      .abort_ready_i              (abort_ready_i),
      .launch_busy_queue_i        (launch_busy_queue_i),
      .launch_busy_valid_i        (launch_busy_valid_i)
  );

  // ===========================================================================
  // Index tables
  // ===========================================================================

  opw_cmdq_index #(
      .Cfg      (Cfg),
      .NumReads (2),
      .NumWrites(1)
  ) u_write_index (
      .clk_i      (clk_i),
      .rst_sync_ni(rst_sync_ni),
      .raddr_i    ({launch_done_queue_i, index_queue}),
      .rdata_o    ({launch_write_index, index_write}),
      .we_i       (write_index_we),
      .waddr_i    (write_index_waddr),
      .wdata_i    (write_index_wdata)
  );

  // The launched packet's own index is the fetch index, so no read is needed
  opw_cmdq_index #(
      .Cfg      (Cfg),
      .NumReads (2),
      .NumWrites(2)
  ) u_fetch_index (
      .clk_i      (clk_i),
      .rst_sync_ni(rst_sync_ni),
      .raddr_i    ({fetch_issue_queue_i, index_queue}),
      .rdata_o    ({fetch_issue_index_o, index_fetch}),
      .we_i       ({fetch_index_we, launch_done_valid_i}),
      .waddr_i    ({qreg_queue, launch_done_queue_i}),
      .wdata_i    ({index_read, launch_done_next})
  );

  // A failed release leaves the slot owned, so the read index stays
  opw_cmdq_index #(
      .Cfg      (Cfg),
      .NumReads (3),
      .NumWrites(2)
  ) u_read_index (
      .clk_i      (clk_i),
      .rst_sync_ni(rst_sync_ni),
      .raddr_i    ({header_ack_queue_i, writeback_ctx_queue_i, index_queue}),
      .rdata_o    ({header_ack_index_o, writeback_index_o, index_read}),
      .we_i       ({read_index_we, header_ack_write}),
      .waddr_i    ({qreg_queue, header_ack_queue_i}),
      .wdata_i    ({qreg_wdata, header_ack_next})
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  launch_index_is_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_sync_ni)
    launch_done_valid_i |-> launch_done_index_i == u_fetch_index.entry_q[launch_done_queue_i]);

  release_after_launch :
  assert property (@(posedge clk_i) disable iff (!rst_sync_ni)
    header_ack_valid_i |-> u_read_index.entry_q[header_ack_queue_i] != u_fetch_index.entry_q[header_ack_queue_i]);

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue_checks
    ahead_matches :
    assert property (@(posedge clk_i) disable iff (!rst_sync_ni) ahead_o[q] == (u_fetch_index.entry_q[q] != u_write_index.entry_q[q]));

    read_not_past_fetch :
    assert property (@(posedge clk_i) disable iff (!rst_sync_ni)
      state_o[q] == QueueActive |-> (u_fetch_index.entry_q[q] - u_read_index.entry_q[q]) <= (u_write_index.entry_q[q] - u_read_index.entry_q[q]));
  end
`endif

endmodule
