// =============================================================================
// opw_cmdq.sv : Command queues, packet fetch, launch and barriers
// =============================================================================

module opw_cmdq
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg
) (
    input logic        clk_i,
    input logic        rst_sync_ni,
    input logic        enable_i,
    input logic [31:0] backoff_i,
    input logic [31:0] poll_interval_i,

    // opw_csr
    input  doorbell_t  doorbell_i,
    input  logic       doorbell_valid_i,
    output logic       doorbell_ready_o,
    input  qreg_req_t  qreg_req_i,
    input  logic       qreg_req_valid_i,
    output logic       qreg_req_ready_o,
    output qreg_rsp_t  qreg_rsp_o,
    output logic       qreg_rsp_valid_o,
    output err_event_t err_event_o,
    output logic       err_event_valid_o,
    input  logic       err_event_ready_i,

    // opw_rd packet fetch client
    output rd_ctrl_req_t fetch_req_o,
    output logic         fetch_req_valid_o,
    input  logic         fetch_req_ready_i,
    input  rd_ctrl_rsp_t fetch_rsp_i,
    input  logic         fetch_rsp_valid_i,
    output logic         fetch_rsp_ready_o,

    // opw_rd signal read client
    output rd_ctrl_req_t signal_req_o,
    output logic         signal_req_valid_o,
    input  logic         signal_req_ready_i,
    input  rd_ctrl_rsp_t signal_rsp_i,
    input  logic         signal_rsp_valid_i,
    output logic         signal_rsp_ready_o,

    // opw_wr control client
    output wr_ctrl_req_t wr_req_o,
    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_ctrl_rsp_t wr_rsp_i,        // responses are matched in order, not by tag
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         wr_rsp_valid_i,
    output logic         wr_rsp_ready_o,

    // Completion records written by opw_wr. Every waiting barrier is read
    // again on a note, so the address is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input addr_t signal_note_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  signal_note_valid_i,

    // opw_sched
    output launch_t     launch_o,
    output logic        launch_valid_o,
    input  logic        launch_ready_i,
    input  retire_t     retire_i,
    input  logic        retire_valid_i,
    output logic        retire_ready_o,
    output queue_id_t   abort_queue_o,
    output status_e     abort_code_o,
    output logic        abort_valid_o,
    input  logic        abort_ready_i,
    output perf_event_t perf_o,
    output logic        busy_o
);

  localparam int unsigned NumQueues = Cfg.NumQueues;

  logic                               doorbell_taken;
  err_event_t                         table_event;
  logic                               table_event_valid;
  logic                               table_event_ready;
  queue_state_e    [   NumQueues-1:0] state;
  logic            [   NumQueues-1:0] ahead;
  logic            [   NumQueues-1:0] in_flight;
  logic            [   NumQueues-1:0] held_packet;
  logic            [   NumQueues-1:0] launching;
  logic            [   NumQueues-1:0] barrier_wait;
  logic            [   NumQueues-1:0] queue_backoff;
  logic            [   NumQueues-1:0] read_dirty;
  logic            [   NumQueues-1:0] hold_ok;
  logic            [   NumQueues-1:0] held_barrier;
  logic            [   NumQueues-1:0] disable_pending;
  logic            [   NumQueues-1:0] abort_pending;
  logic                               stop_pending;
  queue_id_t                          stop_queue;
  logic                               door_fail;
  queue_id_t                          door_queue;
  queue_id_t                          launch_drop_queue;
  logic                               launch_drop_valid;
  logic            [   NumQueues-1:0] queue_aborted;
  logic            [   NumQueues-1:0] queue_busy;
  queue_id_t                          fetch_ctx_queue;
  logic                               fetch_ctx_read;
  addr_t                              fetch_ctx_base;
  logic            [             4:0] fetch_ctx_size_log2;
  pasid_t                             fetch_ctx_pasid;
  queue_id_t                          writeback_ctx_queue;
  logic                               writeback_ctx_read;
  logic                               writeback_ctx_grant;
  logic            [AxiAddrWidth-1:2] writeback_ctx_addr;
  pasid_t                             writeback_ctx_pasid;
  index_t                             writeback_index;
  queue_id_t                          fetch_issue_queue;
  logic                               fetch_issue_valid;
  index_t                             fetch_issue_index;
  queue_id_t                          fetch_done_queue;
  logic                               fetch_done_valid;
  logic                               fetch_done_owned;
  logic                               fetch_done_invalid;
  logic                               fetch_done_barrier_bit;
  logic                               fetch_done_barrier_packet;
  queue_id_t                          backoff_queue;
  logic                               backoff_valid;
  queue_id_t                          launch_pick_queue;
  logic                               launch_pick_valid;
  queue_id_t                          launch_done_queue;
  logic                               launch_done_valid;
  logic                               launch_done_barrier;
  index_t                             launch_done_index;
  queue_id_t                          barrier_end_queue;
  logic                               barrier_end_valid;
  queue_id_t                          header_ack_queue;
  logic                               header_ack_valid;
  logic                               header_ack_ok;
  index_t                             header_ack_index;
  queue_id_t                          read_issue_queue;
  logic                               read_issue_valid;
  queue_id_t                          read_ack_queue;
  logic                               read_ack_valid;
  logic            [   NumQueues-1:0] fail;
  status_e         [   NumQueues-1:0] fail_code;
  logic                               retire_taken;
  queue_id_t                          launch_busy_queue;
  logic                               launch_busy_valid;

  logic                               barrier_start;
  barrier_packet_t                    barrier_packet;
  logic                               barrier_grant;
  beat_t                              barrier_data;
  index_t                             barrier_index;
  pasid_t                             barrier_pasid;
  logic                               barrier_read;
  queue_id_t                          barrier_read_queue;
  wr_ctrl_req_t                       barrier_record;
  logic                               barrier_record_valid;
  logic                               barrier_record_ready;
  queue_id_t                          barrier_ack_queue;
  logic                               barrier_ack_valid;
  queue_id_t                          barrier_fail_queue;
  logic                               barrier_fail_valid;
  status_e                            barrier_fail_code;
  err_event_t                         barrier_event;
  logic                               barrier_event_valid;
  logic                               barrier_event_ready;
  logic                               barrier_busy;

  logic            [   NumQueues-1:0] eligible;
  queue_id_t                          fetch_fail_queue;
  logic                               fetch_fail_valid;
  status_e                            fetch_fail_code;
  logic                               buffer_write;
  queue_id_t                          buffer_write_queue;
  beat_t                              buffer_write_data;
  index_t                             buffer_write_index;
  pasid_t                             buffer_write_pasid;
  logic            [AxiAddrWidth-1:6] buffer_write_slot;
  err_event_t                         fetch_event;
  logic                               fetch_event_valid;
  logic                               fetch_event_ready;
  logic                               fetch_busy;

  // ===========================================================================
  // Queue table
  // ===========================================================================

  opw_cmdq_table #(
      .Cfg(Cfg)
  ) u_table (
      .clk_i                      (clk_i),
      .rst_sync_ni                (rst_sync_ni),
      .doorbell_i                 (doorbell_i),
      .doorbell_valid_i           (doorbell_valid_i),
      .doorbell_ready_o           (doorbell_ready_o),
      .doorbell_taken_o           (doorbell_taken),
      .qreg_req_i                 (qreg_req_i),
      .qreg_req_valid_i           (qreg_req_valid_i),
      .qreg_req_ready_o           (qreg_req_ready_o),
      .qreg_rsp_o                 (qreg_rsp_o),
      .qreg_rsp_valid_o           (qreg_rsp_valid_o),
      .err_event_o                (table_event),
      .err_event_valid_o          (table_event_valid),
      .err_event_ready_i          (table_event_ready),
      .state_o                    (state),
      .ahead_o                    (ahead),
      .in_flight_o                (in_flight),
      .held_packet_o              (held_packet),
      .launching_o                (launching),
      .barrier_wait_o             (barrier_wait),
      .backoff_o                  (queue_backoff),
      .read_dirty_o               (read_dirty),
      .hold_ok_o                  (hold_ok),
      .held_barrier_o             (held_barrier),
      .disable_pending_o          (disable_pending),
      .abort_pending_o            (abort_pending),
      .stop_pending_o             (stop_pending),
      .stop_queue_o               (stop_queue),
      .door_fail_o                (door_fail),
      .door_queue_o               (door_queue),
      .aborted_o                  (queue_aborted),
      .busy_o                     (queue_busy),
      .fetch_ctx_queue_i          (fetch_ctx_queue),
      .fetch_ctx_read_i           (fetch_ctx_read),
      .fetch_base_o               (fetch_ctx_base),
      .fetch_size_log2_o          (fetch_ctx_size_log2),
      .fetch_pasid_o              (fetch_ctx_pasid),
      .writeback_ctx_queue_i      (writeback_ctx_queue),
      .writeback_ctx_read_i       (writeback_ctx_read),
      .writeback_ctx_grant_o      (writeback_ctx_grant),
      .writeback_addr_o           (writeback_ctx_addr),
      .writeback_pasid_o          (writeback_ctx_pasid),
      .writeback_index_o          (writeback_index),
      .fetch_issue_queue_i        (fetch_issue_queue),
      .fetch_issue_valid_i        (fetch_issue_valid),
      .fetch_issue_index_o        (fetch_issue_index),
      .fetch_done_queue_i         (fetch_done_queue),
      .fetch_done_valid_i         (fetch_done_valid),
      .fetch_done_owned_i         (fetch_done_owned),
      .fetch_done_invalid_i       (fetch_done_invalid),
      .fetch_done_barrier_bit_i   (fetch_done_barrier_bit),
      .fetch_done_barrier_packet_i(fetch_done_barrier_packet),
      .backoff_done_queue_i       (backoff_queue),
      .backoff_done_valid_i       (backoff_valid),
      .launch_pick_queue_i        (launch_pick_queue),
      .launch_pick_valid_i        (launch_pick_valid),
      .launch_done_queue_i        (launch_done_queue),
      .launch_done_valid_i        (launch_done_valid),
      .launch_done_barrier_i      (launch_done_barrier),
      .launch_done_index_i        (launch_done_index),
      .launch_drop_queue_i        (launch_drop_queue),
      .launch_drop_valid_i        (launch_drop_valid),
      .barrier_end_queue_i        (barrier_end_queue),
      .barrier_end_valid_i        (barrier_end_valid),
      .header_ack_queue_i         (header_ack_queue),
      .header_ack_valid_i         (header_ack_valid),
      .header_ack_ok_i            (header_ack_ok),
      .header_ack_index_o         (header_ack_index),
      .read_issue_queue_i         (read_issue_queue),
      .read_issue_valid_i         (read_issue_valid),
      .read_ack_queue_i           (read_ack_queue),
      .read_ack_valid_i           (read_ack_valid),
      .fail_i                     (fail),
      .fail_code_i                (fail_code),
      .retire_i                   (retire_i),
      .retire_valid_i             (retire_taken),
      .abort_queue_o              (abort_queue_o),
      .abort_code_o               (abort_code_o),
      .abort_valid_o              (abort_valid_o),
      .abort_ready_i              (abort_ready_i),
      .launch_busy_queue_i        (launch_busy_queue),
      .launch_busy_valid_i        (launch_busy_valid)
  );

  // ===========================================================================
  // Packet buffer, launch, release and control writes
  // ===========================================================================

  opw_cmdq_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk_i                 (clk_i),
      .rst_sync_ni           (rst_sync_ni),
      .enable_i              (enable_i),
      .err_event_o           (err_event_o),
      .err_event_valid_o     (err_event_valid_o),
      .err_event_ready_i     (err_event_ready_i),
      .wr_req_o              (wr_req_o),
      .wr_req_valid_o        (wr_req_valid_o),
      .wr_req_ready_i        (wr_req_ready_i),
      .wr_rsp_i              (wr_rsp_i),
      .wr_rsp_valid_i        (wr_rsp_valid_i),
      .wr_rsp_ready_o        (wr_rsp_ready_o),
      .launch_o              (launch_o),
      .launch_valid_o        (launch_valid_o),
      .launch_ready_i        (launch_ready_i),
      .retire_i              (retire_i),
      .retire_valid_i        (retire_valid_i),
      .retire_ready_o        (retire_ready_o),
      .perf_o                (perf_o),
      .busy_o                (busy_o),
      .doorbell_taken_i      (doorbell_taken),
      .table_event_i         (table_event),
      .table_event_valid_i   (table_event_valid),
      .table_event_ready_o   (table_event_ready),
      .state_i               (state),
      .ahead_i               (ahead),
      .in_flight_i           (in_flight),
      .held_packet_i         (held_packet),
      .launching_i           (launching),
      .barrier_wait_i        (barrier_wait),
      .queue_backoff_i       (queue_backoff),
      .read_dirty_i          (read_dirty),
      .hold_ok_i             (hold_ok),
      .held_barrier_i        (held_barrier),
      .disable_pending_i     (disable_pending),
      .queue_busy_i          (queue_busy),
      .stop_pending_i        (stop_pending),
      .stop_queue_i          (stop_queue),
      .door_fail_i           (door_fail),
      .door_queue_i          (door_queue),
      .writeback_ctx_queue_o (writeback_ctx_queue),
      .writeback_ctx_read_o  (writeback_ctx_read),
      .writeback_ctx_grant_i (writeback_ctx_grant),
      .writeback_ctx_addr_i  (writeback_ctx_addr),
      .writeback_ctx_pasid_i (writeback_ctx_pasid),
      .writeback_index_i     (writeback_index),
      .launch_pick_queue_o   (launch_pick_queue),
      .launch_pick_valid_o   (launch_pick_valid),
      .launch_done_queue_o   (launch_done_queue),
      .launch_done_valid_o   (launch_done_valid),
      .launch_done_barrier_o (launch_done_barrier),
      .launch_done_index_o   (launch_done_index),
      .launch_drop_queue_o   (launch_drop_queue),
      .launch_drop_valid_o   (launch_drop_valid),
      .barrier_end_valid_i   (barrier_end_valid),
      .header_ack_queue_o    (header_ack_queue),
      .header_ack_valid_o    (header_ack_valid),
      .header_ack_ok_o       (header_ack_ok),
      .header_ack_index_i    (header_ack_index),
      .read_issue_queue_o    (read_issue_queue),
      .read_issue_valid_o    (read_issue_valid),
      .read_ack_queue_o      (read_ack_queue),
      .read_ack_valid_o      (read_ack_valid),
      .fail_o                (fail),
      .fail_code_o           (fail_code),
      .retire_taken_o        (retire_taken),
      .launch_busy_queue_o   (launch_busy_queue),
      .launch_busy_valid_o   (launch_busy_valid),
      .barrier_start_o       (barrier_start),
      .barrier_packet_o      (barrier_packet),
      .barrier_grant_o       (barrier_grant),
      .barrier_data_o        (barrier_data),
      .barrier_index_o       (barrier_index),
      .barrier_pasid_o       (barrier_pasid),
      .barrier_read_i        (barrier_read),
      .barrier_read_queue_i  (barrier_read_queue),
      .barrier_record_i      (barrier_record),
      .barrier_record_valid_i(barrier_record_valid),
      .barrier_record_ready_o(barrier_record_ready),
      .barrier_ack_queue_o   (barrier_ack_queue),
      .barrier_ack_valid_o   (barrier_ack_valid),
      .barrier_fail_queue_i  (barrier_fail_queue),
      .barrier_fail_valid_i  (barrier_fail_valid),
      .barrier_fail_code_i   (barrier_fail_code),
      .barrier_event_i       (barrier_event),
      .barrier_event_valid_i (barrier_event_valid),
      .barrier_event_ready_o (barrier_event_ready),
      .barrier_busy_i        (barrier_busy),
      .eligible_o            (eligible),
      .fetch_fail_queue_i    (fetch_fail_queue),
      .fetch_fail_valid_i    (fetch_fail_valid),
      .fetch_fail_code_i     (fetch_fail_code),
      .buffer_write_i        (buffer_write),
      .buffer_write_queue_i  (buffer_write_queue),
      .buffer_write_data_i   (buffer_write_data),
      .buffer_write_index_i  (buffer_write_index),
      .buffer_write_pasid_i  (buffer_write_pasid),
      .buffer_write_slot_i   (buffer_write_slot),
      .fetch_event_i         (fetch_event),
      .fetch_event_valid_i   (fetch_event_valid),
      .fetch_event_ready_o   (fetch_event_ready),
      .fetch_busy_i          (fetch_busy)
  );

  // ===========================================================================
  // Packet fetch
  // ===========================================================================

  opw_cmdq_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i                (clk_i),
      .rst_sync_ni          (rst_sync_ni),
      .backoff_i            (backoff_i),
      .eligible_i           (eligible),
      .state_i              (state),
      .issue_index_i        (fetch_issue_index),
      .ctx_queue_o          (fetch_ctx_queue),
      .ctx_read_o           (fetch_ctx_read),
      .ctx_base_i           (fetch_ctx_base),
      .ctx_size_log2_i      (fetch_ctx_size_log2),
      .ctx_pasid_i          (fetch_ctx_pasid),
      .fetch_req_o          (fetch_req_o),
      .fetch_req_valid_o    (fetch_req_valid_o),
      .fetch_req_ready_i    (fetch_req_ready_i),
      .fetch_rsp_i          (fetch_rsp_i),
      .fetch_rsp_valid_i    (fetch_rsp_valid_i),
      .fetch_rsp_ready_o    (fetch_rsp_ready_o),
      .issue_queue_o        (fetch_issue_queue),
      .issue_valid_o        (fetch_issue_valid),
      .done_queue_o         (fetch_done_queue),
      .done_valid_o         (fetch_done_valid),
      .done_owned_o         (fetch_done_owned),
      .done_invalid_o       (fetch_done_invalid),
      .done_barrier_bit_o   (fetch_done_barrier_bit),
      .done_barrier_packet_o(fetch_done_barrier_packet),
      .backoff_queue_o      (backoff_queue),
      .backoff_valid_o      (backoff_valid),
      .fail_queue_o         (fetch_fail_queue),
      .fail_valid_o         (fetch_fail_valid),
      .fail_code_o          (fetch_fail_code),
      .buffer_write_o       (buffer_write),
      .buffer_queue_o       (buffer_write_queue),
      .buffer_data_o        (buffer_write_data),
      .buffer_index_o       (buffer_write_index),
      .buffer_pasid_o       (buffer_write_pasid),
      .buffer_slot_o        (buffer_write_slot),
      .err_event_o          (fetch_event),
      .err_event_valid_o    (fetch_event_valid),
      .err_event_ready_i    (fetch_event_ready),
      .busy_o               (fetch_busy)
  );

  // ===========================================================================
  // Barrier engine
  // ===========================================================================

  opw_cmdq_barrier #(
      .Cfg(Cfg)
  ) u_barrier (
      .clk_i             (clk_i),
      .rst_sync_ni       (rst_sync_ni),
      .poll_interval_i   (poll_interval_i),
      .state_i           (state),
      .aborted_i         (queue_aborted),
      .abort_pending_i   (abort_pending),
      .start_queue_i     (launch_done_queue),
      .start_valid_i     (barrier_start),
      .start_packet_i    (barrier_packet),
      .buffer_read_o     (barrier_read),
      .buffer_queue_o    (barrier_read_queue),
      .buffer_grant_i    (barrier_grant),
      .buffer_data_i     (barrier_data),
      .buffer_index_i    (barrier_index),
      .buffer_pasid_i    (barrier_pasid),
      .signal_req_o      (signal_req_o),
      .signal_req_valid_o(signal_req_valid_o),
      .signal_req_ready_i(signal_req_ready_i),
      .signal_rsp_i      (signal_rsp_i),
      .signal_rsp_valid_i(signal_rsp_valid_i),
      .signal_rsp_ready_o(signal_rsp_ready_o),
      .record_o          (barrier_record),
      .record_valid_o    (barrier_record_valid),
      .record_ready_i    (barrier_record_ready),
      .record_ack_queue_i(barrier_ack_queue),
      .record_ack_valid_i(barrier_ack_valid),
      .signal_note_i     (signal_note_valid_i),
      .end_queue_o       (barrier_end_queue),
      .end_valid_o       (barrier_end_valid),
      .fail_queue_o      (barrier_fail_queue),
      .fail_valid_o      (barrier_fail_valid),
      .fail_code_o       (barrier_fail_code),
      .err_event_o       (barrier_event),
      .err_event_valid_o (barrier_event_valid),
      .err_event_ready_i (barrier_event_ready),
      .busy_o            (barrier_busy)
  );

endmodule
