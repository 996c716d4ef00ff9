// =============================================================================
// opw_cmdq_access.sv : Doorbell check, queue registers and contexts
// =============================================================================

module opw_cmdq_access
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

    // queue state seen by the doorbell check and the register requests
    input queue_state_e [NumQueues-1:0]                 state_i,
    input logic         [NumQueues-1:0][ CodeWidth-1:0] code_i,
    input logic         [NumQueues-1:0][CountWidth-1:0] jobs_i,
    input logic         [NumQueues-1:0][CountWidth-1:0] held_i,
    input logic         [NumQueues-1:0]                 drained_i,

    // shared read port of the three index tables
    output queue_id_t index_queue_o,
    input  index_t    index_write_i,
    input  index_t    index_fetch_i,
    input  index_t    index_read_i,

    // index table writes of this unit
    output logic      write_index_we_o,
    output queue_id_t write_index_waddr_o,
    output index_t    write_index_wdata_o,
    output logic      fetch_index_we_o,
    output logic      read_index_we_o,
    output queue_id_t qreg_queue_o,
    output index_t    qreg_wdata_o,

    // queue state changes of this unit
    output logic                      door_write_o,
    output logic                      door_fail_o,
    output queue_id_t                 door_queue_o,
    output logic                      qreg_abort_o,
    output logic                      qreg_enable_o,
    output logic                      qreg_disable_o,
    output logic      [NumQueues-1:0] disable_pending_o,
    output logic      [NumQueues-1:0] abort_pending_o,
    output logic                      stop_pending_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  // ===========================================================================
  // Types
  // ===========================================================================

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
  // Shared signals
  // ===========================================================================

  logic                           qreg_accept;
  logic                           qreg_valid_q;
  qreg_req_t                      qreg_q;
  logic                           qreg_done;
  logic                           qreg_error;
  logic                           qreg_apply;
  logic           [         31:0] qreg_rdata;
  queue_id_t                      qreg_queue;

  logic                           context_write;
  context_t                       context_wdata;
  logic                           shared_read;
  queue_id_t                      shared_queue;
  context_t                       shared_context;
  fetch_context_t                 fetch_context;
  fetch_context_t                 fetch_context_wdata;
  logic           [NumQueues-1:0] context_set_q;

  logic                           log_valid_q;
  err_event_t                     log_q;
  logic                           log_free;

  assign log_free   = !log_valid_q || err_event_ready_i;
  assign qreg_queue = qreg_q.queue_id;

  // ===========================================================================
  // Doorbell pipeline
  // ===========================================================================

  // The read stage takes the indexes from the tables and forms both
  // differences. The check stage compares them, tests the queue state and
  // writes the write index.
  logic             door_read_valid_q;
  queue_id_t        door_read_queue_q;
  index_t           door_read_value_q;
  logic             door_read_advance;

  logic             door_check_valid_q;
  queue_id_t        door_check_queue_q;
  index_t           door_check_value_q;
  index_t           door_check_ahead_diff_q;
  index_t           door_check_over_diff_q;
  logic      [ 4:0] door_check_size_q;
  logic             door_check_ahead;
  logic             door_check_over;
  logic             door_check_active;
  logic             door_check_fire;
  logic             door_check_write;
  logic             door_check_log;
  logic             door_check_fail;

  logic             door_bypass;
  index_t           door_ahead_table;
  index_t           door_ahead_bypass;
  index_t           door_over_diff;
  logic      [32:0] door_ring_size;

  assign door_ring_size = 33'(1) << door_check_size_q;
  assign door_check_ahead = !door_check_ahead_diff_q[IndexWidth-1] && door_check_ahead_diff_q != '0;
  assign door_check_over = {1'b0, door_check_over_diff_q} > door_ring_size;
  assign door_check_active = state_i[door_check_queue_q] == QueueActive;

  assign door_check_log = door_check_valid_q
                        && (!door_check_active || (door_check_ahead && door_check_over));
  assign door_check_fire = door_check_valid_q && (!door_check_log || log_free);

  // A write logs nothing, so it never waits for the log. Leaving the fire
  // term out keeps the log ready off the bypass select.
  assign door_check_write = door_check_valid_q && door_check_active
                          && door_check_ahead && !door_check_over;
  assign door_check_fail = door_check_fire && door_check_active
                         && door_check_ahead && door_check_over;

  assign door_read_advance = door_read_valid_q && (!door_check_valid_q || door_check_fire);

  // The doorbell read stage and a held register request never meet, so they
  // share one read port of each index table. The address has a flop of its
  // own, loaded with whichever of the two is accepted.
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

  assign index_queue_o = index_queue_q;

  // Two doorbells of one queue in consecutive cycles would otherwise compare
  // against the old write index, and a late stale doorbell could move it
  // backwards. The difference is formed against both the table and the
  // check stage value, and the select comes after the subtract, to keep
  // the check stage compare off the subtract path.
  always_comb begin
    door_bypass       = door_check_write && door_check_queue_q == door_read_queue_q;
    door_ahead_table  = door_read_value_q - index_write_i;
    door_ahead_bypass = door_read_value_q - door_check_value_q;
    door_over_diff    = door_read_value_q - index_read_i;
  end

  assign doorbell_ready_o = !qreg_req_valid_i && !qreg_valid_q
                          && (!door_read_valid_q || door_read_advance);
  assign doorbell_taken_o = doorbell_valid_i && doorbell_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      door_read_valid_q       <= 1'b0;
      door_read_queue_q       <= '0;
      door_read_value_q       <= '0;
      door_check_valid_q      <= 1'b0;
      door_check_queue_q      <= '0;
      door_check_value_q      <= '0;
      door_check_ahead_diff_q <= '0;
      door_check_over_diff_q  <= '0;
      door_check_size_q       <= '0;
    end else begin
      if (door_check_fire) begin
        door_check_valid_q <= 1'b0;
      end
      if (door_read_advance) begin
        door_check_valid_q      <= 1'b1;
        door_check_queue_q      <= door_read_queue_q;
        door_check_value_q      <= door_read_value_q;
        door_check_ahead_diff_q <= door_bypass ? door_ahead_bypass : door_ahead_table;
        door_check_over_diff_q  <= door_over_diff;
        door_check_size_q       <= shared_context.size_log2;
        door_read_valid_q       <= 1'b0;
      end
      if (doorbell_taken_o) begin
        door_read_valid_q <= 1'b1;
        door_read_queue_q <= doorbell_i.queue_id;
        door_read_value_q <= doorbell_i.index;
      end
    end
  end

  assign door_write_o                  = door_check_write;
  assign door_fail_o                   = door_check_fail;
  assign door_queue_o                  = door_check_queue_q;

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
      .waddr_i(qreg_queue),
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
      .waddr_i(qreg_queue),
      .wdata_i(context_wdata),
      .re_i   (shared_read),
      .raddr_i(shared_queue),
      .rdata_o(shared_context)
  );

  // The doorbell read stage takes its ring size from the shared copy when it
  // moves on, so the write-back waits while that stage is occupied.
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_set_q <= '0;
    end else if (context_write) begin
      context_set_q[qreg_queue] <= 1'b1;
    end
  end

  // ===========================================================================
  // Queue context requests
  // ===========================================================================

  logic     qreg_write;
  logic     qreg_disabled;
  logic     qreg_abort;
  logic     qreg_enable;
  logic     qreg_disable;
  logic     qreg_log;
  logic     qreg_first_q;
  context_t qreg_context;

  // A context that was never written reads as zero, as after reset, so the RAM
  // needs no clearing pass.
  assign qreg_context  = context_set_q[qreg_queue] ? shared_context : '0;
  assign qreg_write    = qreg_q.write;
  assign qreg_disabled = state_i[qreg_queue] == QueueDisabled;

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
          qreg_rdata = {16'(code_i[qreg_queue]), 8'(jobs_i[qreg_queue]), 6'd0, state_i[qreg_queue]};
        end
        WordWrIndex:  qreg_rdata = index_write_i;
        WordRdIndex:  qreg_rdata = index_read_i;
        WordFetch:    qreg_rdata = index_fetch_i;
        WordHeld:     qreg_rdata = 32'($signed(held_i[qreg_queue]));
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
          WordStatus, WordWrIndex, WordFetch, WordHeld: ;
          WordCtrl: begin
            if (qreg_q.wdata[1]) begin
              // An abort takes effect from the second cycle of the request
              // on, so the barrier engine sees it pending from a flop first.
              qreg_abort = state_i[qreg_queue] == QueueActive;
              qreg_log   = qreg_abort;
              qreg_done  = !qreg_abort || (log_free && !qreg_first_q);
            end else if (qreg_q.wdata[0]) begin
              if (qreg_disabled) begin
                qreg_error  = qreg_context.size_log2 == '0
                            || qreg_context.size_log2 > 5'(MaxSizeLog2);
                qreg_enable = !qreg_error;
              end
            end else if (!qreg_disabled) begin
              // A disable waits for the queue's fetches and releases, and is
              // refused while jobs or barriers are in flight.
              if (jobs_i[qreg_queue] != '0) begin
                qreg_error = 1'b1;
              end else begin
                qreg_disable = drained_i[qreg_queue];
                qreg_done    = drained_i[qreg_queue];
              end
            end
          end
          default: qreg_error = 1'b1;
        endcase
        qreg_rdata = '0;
      end
    end
  end

  assign qreg_apply = qreg_done && qreg_write && !qreg_error;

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
    if (qreg_apply) begin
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

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      disable_pending_o[q] = qreg_valid_q && qreg_queue == queue_id_t'(q);
      abort_pending_o[q]   = disable_pending_o[q] && qreg_write && qreg_q.word == WordCtrl
                           && qreg_q.wdata[1];
    end
  end

  // A held CTRL write that can abort or disable the queue of qreg_queue_o
  assign stop_pending_o      = qreg_valid_q && qreg_write && qreg_q.word == WordCtrl
                             && (qreg_q.wdata[1] || !qreg_q.wdata[0]);

  assign qreg_abort_o        = qreg_apply && qreg_abort;
  assign qreg_enable_o       = qreg_apply && qreg_enable;
  assign qreg_disable_o      = qreg_apply && qreg_disable;

  // ===========================================================================
  // Index table writes
  // ===========================================================================

  // The doorbell check and an enable never meet, so they share one write port
  // of the write index. An enable also sets the fetch index to RD_INDEX.
  assign write_index_we_o    = door_check_write || qreg_enable_o;
  assign write_index_waddr_o = door_check_write ? door_check_queue_q : qreg_queue;
  assign write_index_wdata_o = door_check_write ? door_check_value_q : index_read_i;
  assign fetch_index_we_o    = qreg_enable_o;
  assign read_index_we_o     = qreg_apply && qreg_q.word == WordRdIndex;
  assign qreg_queue_o        = qreg_queue;
  assign qreg_wdata_o        = qreg_q.wdata;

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
        log_q.packet_index <= index_read_i;
        log_q.code         <= StatusAborted;
        log_q.addr         <= '0;
      end
    end
  end

  assign err_event_o       = log_q;
  assign err_event_valid_o = log_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  doorbell_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    doorbell_valid_i && !doorbell_ready_o |=> doorbell_valid_i && $stable(
      doorbell_i
  ));

  err_event_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_event_valid_o && !err_event_ready_i |=> err_event_valid_o && $stable(
      err_event_o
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

  // The barrier engine takes its registered copy of a pending abort as the
  // abort, so an abort never takes effect in the first cycle of its request.
  abort_after_first_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qreg_abort_o |-> !qreg_first_q);

  index_ports_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(door_read_valid_q && qreg_valid_q));

  index_port_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    door_read_valid_q || qreg_valid_q |->
    index_queue_q == (door_read_valid_q ? door_read_queue_q : qreg_q.queue_id));

  register_waits_for_doorbells :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qreg_valid_q |-> !door_check_valid_q);
`endif

endmodule
