// =============================================================================
// opw_cmdq_fetch.sv : Packet fetch, ownership check and back-off
// =============================================================================

module opw_cmdq_fetch
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg,
    localparam int unsigned NumQueues = Cfg.NumQueues
) (
    input logic        clk_i,
    input logic        rst_sync_ni,
    input logic [31:0] backoff_i,

    input logic         [NumQueues-1:0] eligible_i,
    input queue_state_e [NumQueues-1:0] state_i,
    input index_t                       issue_index_i,

    // queue context, read at issue and used in the address stage
    output queue_id_t       ctx_queue_o,
    output logic            ctx_read_o,
    input  addr_t           ctx_base_i,
    input  logic      [4:0] ctx_size_log2_i,
    input  pasid_t          ctx_pasid_i,

    // opw_rd fetch client
    output rd_ctrl_req_t fetch_req_o,
    output logic         fetch_req_valid_o,
    input  logic         fetch_req_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_ctrl_rsp_t fetch_rsp_i,        // last is always set on a single beat
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         fetch_rsp_valid_i,
    output logic         fetch_rsp_ready_o,

    // table events
    output queue_id_t issue_queue_o,
    output logic      issue_valid_o,
    output queue_id_t done_queue_o,
    output logic      done_valid_o,
    output logic      done_owned_o,
    output logic      done_invalid_o,
    output logic      done_barrier_bit_o,
    output logic      done_barrier_packet_o,
    output queue_id_t backoff_queue_o,
    output logic      backoff_valid_o,
    output queue_id_t fail_queue_o,
    output logic      fail_valid_o,
    output status_e   fail_code_o,

    // packet buffer write
    output logic                         buffer_write_o,
    output queue_id_t                    buffer_queue_o,
    output beat_t                        buffer_data_o,
    output index_t                       buffer_index_o,
    output pasid_t                       buffer_pasid_o,
    output logic      [AxiAddrWidth-1:6] buffer_slot_o,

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

  localparam int unsigned PoolDepth = Cfg.RdFetchPool;
  localparam int unsigned PoolCountWidth = $clog2(PoolDepth + 1);
  localparam int unsigned QueueCountWidth = $clog2(NumQueues + 1);
  localparam int unsigned QueueSelWidth = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned SlotOffsetWidth = 16 + 6;

  typedef struct packed {
    queue_id_t               queue_id;
    index_t                  index;
    pasid_t                  pasid;
    logic [AxiAddrWidth-1:6] slot;
  } flight_t;

  typedef struct packed {
    queue_id_t queue_id;
    index_t    deadline;
  } backoff_t;

  // ===========================================================================
  // Arbiter
  // ===========================================================================

  logic                              pick_valid_q;
  queue_id_t                         pick_queue_q;
  index_t                            pick_index_q;
  logic                              request_valid_q;
  rd_ctrl_req_t                      request_q;
  flight_t                           request_flight_q;
  logic         [PoolCountWidth-1:0] flight_count;
  logic                              can_issue;
  logic                              arb_valid;
  logic         [ QueueSelWidth-1:0] arb_index;
  logic         [     NumQueues-1:0] arb_ready_unused;
  logic                              arb_data_unused;
  logic                              request_taken;

  assign request_taken = request_valid_q && fetch_req_ready_i;

  // One issue every other cycle at most, and never more fetches than the pool
  assign can_issue = !pick_valid_q && (!request_valid_q || fetch_req_ready_i)
                   && (32'(flight_count) + 32'(request_valid_q) < PoolDepth);

  // Requests are masked with the issue condition, so the arbiter never holds a
  // stalled grant while the eligibility of a queue changes.
  opw_rr_arb #(
      .T(logic),
      .N(NumQueues)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i ('0),
      .req_valid_i(eligible_i & {NumQueues{can_issue}}),
      .req_ready_o(arb_ready_unused),
      .out_data_o (arb_data_unused),
      .out_valid_o(arb_valid),
      .out_ready_i(can_issue),
      .out_index_o(arb_index)
  );

  assign issue_valid_o = arb_valid && can_issue;
  assign issue_queue_o = queue_id_t'(arb_index);
  assign ctx_read_o    = issue_valid_o;
  assign ctx_queue_o   = issue_queue_o;

  // ===========================================================================
  // Address stage and request register
  // ===========================================================================

  logic   [SlotOffsetWidth-1:0] slot_offset;
  index_t                       slot_mask;
  addr_t                        slot_addr;

  // The context RAM was read in the issue cycle, so its data is here now.
  always_comb begin
    slot_mask   = (index_t'(1) << ctx_size_log2_i) - 1'b1;
    slot_offset = SlotOffsetWidth'({pick_index_q & slot_mask, 6'd0});
    slot_addr   = ctx_base_i + addr_t'(slot_offset);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q     <= 1'b0;
      pick_queue_q     <= '0;
      pick_index_q     <= '0;
      request_valid_q  <= 1'b0;
      request_q        <= '0;
      request_flight_q <= '0;
    end else begin
      if (request_taken) begin
        request_valid_q <= 1'b0;
      end
      if (pick_valid_q) begin
        pick_valid_q              <= 1'b0;
        request_valid_q           <= 1'b1;
        request_q.addr            <= slot_addr;
        request_q.beats           <= 5'd1;
        request_q.pasid           <= ctx_pasid_i;
        request_q.job             <= '0;
        request_q.tag             <= pick_queue_q;
        request_flight_q.queue_id <= pick_queue_q;
        request_flight_q.index    <= pick_index_q;
        request_flight_q.pasid    <= ctx_pasid_i;
        request_flight_q.slot     <= slot_addr[AxiAddrWidth-1:6];
      end
      if (issue_valid_o) begin
        pick_valid_q <= 1'b1;
        pick_queue_q <= issue_queue_o;
        pick_index_q <= issue_index_i;
      end
    end
  end

  assign fetch_req_o       = request_q;
  assign fetch_req_valid_o = request_valid_q;

  // ===========================================================================
  // Fetches in flight
  // ===========================================================================

  // Fetches share one read ID, so their responses return in request order.
  flight_t flight_head;
  logic    flight_valid;
  logic    flight_in_ready_unused;
  logic    response_taken;

  opw_fifo #(
      .T    (flight_t),
      .Depth(PoolDepth)
  ) u_flight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (request_flight_q),
      .in_valid_i (request_taken),
      .in_ready_o (flight_in_ready_unused),
      .out_data_o (flight_head),
      .out_valid_o(flight_valid),
      .out_ready_i(response_taken),
      .count_o    (flight_count)
  );

  // ===========================================================================
  // Response and ownership check
  // ===========================================================================

  // Only the header and the addresses checked for alignment are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_header_t     header;
  cmd_packet_t     command;
  barrier_packet_t barrier;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            active;
  logic            malformed;
  logic            log_valid_q;
  err_event_t      log_q;
  logic            log_free;

  assign header   = pkt_header_t'(fetch_rsp_i.data[15:0]);
  assign command  = cmd_packet_t'(fetch_rsp_i.data);
  assign barrier  = barrier_packet_t'(fetch_rsp_i.data);
  assign active   = state_i[flight_head.queue_id] == QueueActive;
  assign log_free = !log_valid_q || err_event_ready_i;

  always_comb begin
    unique case (header.kind)
      PktSort, PktPartition, PktJoin, PktResume: begin
        malformed = command.completion_addr[5:0] != '0;
      end
      PktBarrierAnd, PktBarrierOr: begin
        malformed = barrier.completion_addr[5:0] != '0;
        for (int s = 0; s < 5; s++) begin
          if (barrier.signal_addr[s][5:0] != '0) malformed = 1'b1;
        end
      end
      PktInvalid: malformed = 1'b0;
      default:    malformed = 1'b1;
    endcase
  end

  assign fetch_rsp_ready_o = flight_valid && log_free;
  assign response_taken = fetch_rsp_valid_i && fetch_rsp_ready_o;

  assign done_valid_o = response_taken;
  assign done_queue_o = flight_head.queue_id;
  assign done_owned_o = active && !fetch_rsp_i.error && header.kind != PktInvalid && !malformed;
  assign done_invalid_o = active && !fetch_rsp_i.error && header.kind == PktInvalid;
  assign done_barrier_bit_o = header.barrier;
  assign done_barrier_packet_o = header.kind == PktBarrierAnd || header.kind == PktBarrierOr;

  assign fail_valid_o = response_taken && active && (fetch_rsp_i.error || malformed);
  assign fail_queue_o = flight_head.queue_id;
  assign fail_code_o = fetch_rsp_i.error ? StatusMemoryError : StatusMalformedPacket;

  assign buffer_write_o = response_taken && done_owned_o;
  assign buffer_queue_o = flight_head.queue_id;
  assign buffer_data_o = fetch_rsp_i.data;
  assign buffer_index_o = flight_head.index;
  assign buffer_pasid_o = flight_head.pasid;
  assign buffer_slot_o = flight_head.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_q       <= '0;
    end else begin
      if (err_event_ready_i) begin
        log_valid_q <= 1'b0;
      end
      if (fail_valid_o) begin
        log_valid_q        <= 1'b1;
        log_q.queue_id     <= flight_head.queue_id;
        log_q.packet_index <= flight_head.index;
        log_q.code         <= fail_code_o;
        log_q.addr         <= {flight_head.slot, 6'd0};
      end
    end
  end

  assign err_event_o       = log_q;
  assign err_event_valid_o = log_valid_q;

  // ===========================================================================
  // Back-off
  // ===========================================================================

  // Every queue waits for the same interval, so deadlines leave the FIFO in
  // order and only its head is compared with the cycle count.
  index_t                         cycle_q;
  backoff_t                       backoff_in;
  backoff_t                       backoff_head;
  logic                           backoff_head_valid;
  logic                           backoff_expired;
  logic                           backoff_in_ready_unused;
  logic     [QueueCountWidth-1:0] backoff_count_unused;
  index_t                         backoff_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign backoff_in.queue_id = flight_head.queue_id;
  assign backoff_in.deadline = cycle_q + backoff_i;
  assign backoff_left = backoff_head.deadline - cycle_q;
  assign backoff_expired = backoff_head_valid && (backoff_left == '0 || backoff_left[IndexWidth-1]);

  opw_fifo #(
      .T    (backoff_t),
      .Depth(NumQueues)
  ) u_backoff (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (backoff_in),
      .in_valid_i (response_taken && done_invalid_o),
      .in_ready_o (backoff_in_ready_unused),
      .out_data_o (backoff_head),
      .out_valid_o(backoff_head_valid),
      .out_ready_i(backoff_expired),
      .count_o    (backoff_count_unused)
  );

  assign backoff_valid_o = backoff_expired;
  assign backoff_queue_o = backoff_head.queue_id;

  assign busy_o = pick_valid_q || request_valid_q || flight_valid || log_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_req_valid_o && !fetch_req_ready_i |=> fetch_req_valid_o && $stable(
      fetch_req_o
  ));

  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_rsp_valid_i |-> flight_count != '0);

  response_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    response_taken |-> fetch_rsp_i.tag == flight_head.queue_id);

  flight_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_taken |-> flight_in_ready_unused);

  backoff_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    response_taken && done_invalid_o |-> backoff_in_ready_unused);
`endif

endmodule
