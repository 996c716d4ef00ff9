// =============================================================================
// opw_cmdq_release.sv : Header release and read-index write-back
// =============================================================================

module opw_cmdq_release
  import opw_pkg::*;
#(
    parameter opw_cfg_t Cfg = OpwDefaultCfg,
    parameter int unsigned Depth = 8,
    localparam int unsigned NumQueues = Cfg.NumQueues
) (
    input logic clk_i,
    input logic rst_ni,

    // launched packets
    input  queue_id_t                    push_queue_i,
    input  logic      [AxiAddrWidth-1:6] push_slot_i,
    input  pasid_t                       push_pasid_i,
    input  logic                         push_valid_i,
    output logic                         room_o,

    input logic   [NumQueues-1:0] read_dirty_i,
    input index_t                 read_index_i,

    // queue context, one cycle after a granted read
    output queue_id_t                    ctx_queue_o,
    output logic                         ctx_read_o,
    input  logic                         ctx_grant_i,
    input  logic      [AxiAddrWidth-1:2] ctx_read_addr_i,
    input  pasid_t                       ctx_pasid_i,

    // write requests, marked header release or read index
    output wr_ctrl_req_t req_o,
    output logic         req_header_o,
    output logic         req_valid_o,
    input  logic         req_ready_i,

    output queue_id_t read_issue_queue_o,
    output logic      read_issue_valid_o,
    output logic      busy_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned QueueSelWidth = (NumQueues > 1) ? $clog2(NumQueues) : 1;

  typedef struct packed {
    queue_id_t               queue_id;
    pasid_t                  pasid;
    logic [AxiAddrWidth-1:6] slot;
  } release_t;

  release_t                  push;
  release_t                  head;
  logic                      head_valid;
  logic                      head_taken;
  logic                      push_ready;
  logic     [CountWidth-1:0] count;

  assign push.queue_id = push_queue_i;
  assign push.pasid = push_pasid_i;
  assign push.slot = push_slot_i;

  opw_fifo #(
      .T    (release_t),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (push),
      .in_valid_i (push_valid_i),
      .in_ready_o (push_ready),
      .out_data_o (head),
      .out_valid_o(head_valid),
      .out_ready_i(head_taken),
      .count_o    (count)
  );

  // Room for the packets that the launch stages may still deliver
  assign room_o = 32'(count) + 2 < Depth;

  // ===========================================================================
  // Request register
  // ===========================================================================

  logic                             output_valid_q;
  logic                             output_header_q;
  wr_ctrl_req_t                     output_q;
  logic         [ AxiAddrWidth-1:6] output_addr_q;
  pasid_t                           output_pasid_q;
  queue_id_t                        output_tag_q;
  index_t                           output_index_q;
  logic         [              3:0] output_word_q;
  logic                             output_free;
  logic                             read_free;
  logic                             arb_valid;
  logic         [QueueSelWidth-1:0] arb_index;
  logic         [    NumQueues-1:0] arb_ready_unused;
  logic                             arb_data_unused;
  queue_id_t                        read_queue;
  logic                             read_pending_q;
  queue_id_t                        read_pending_queue_q;
  index_t                           read_pending_index_q;
  logic         [              3:0] read_word;

  assign output_free = !output_valid_q || req_ready_i;

  // Header releases go first, so a read-index write never waits behind the
  // release that would make it dirty again. A read-index write takes two
  // cycles, the context read and then the request register, which it finds
  // empty because no header release may load it in between.
  assign head_taken  = output_free && head_valid && !read_pending_q;
  assign read_free   = output_free && !head_valid && !read_pending_q && ctx_grant_i;

  opw_rr_arb #(
      .T(logic),
      .N(NumQueues)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i ('0),
      .req_valid_i(read_dirty_i & {NumQueues{read_free}}),
      .req_ready_o(arb_ready_unused),
      .out_data_o (arb_data_unused),
      .out_valid_o(arb_valid),
      .out_ready_i(read_free),
      .out_index_o(arb_index)
  );

  assign read_queue         = queue_id_t'(arb_index);
  assign read_issue_valid_o = read_free && arb_valid;
  assign read_issue_queue_o = read_queue;
  assign ctx_read_o         = read_issue_valid_o;
  assign ctx_queue_o        = read_queue;
  assign read_word          = ctx_read_addr_i[5:2];

  // The index is taken in the issue cycle, with the dirty bit cleared
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q       <= 1'b0;
      read_pending_queue_q <= '0;
      read_pending_index_q <= '0;
    end else begin
      read_pending_q <= read_issue_valid_o;
      if (read_issue_valid_o) begin
        read_pending_queue_q <= read_queue;
        read_pending_index_q <= read_index_i;
      end
    end
  end

  // The read index is kept with its word position and placed in the beat at
  // the output, which saves most of a 512-bit data register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_valid_q  <= 1'b0;
      output_header_q <= 1'b0;
      output_addr_q   <= '0;
      output_pasid_q  <= '0;
      output_tag_q    <= '0;
      output_index_q  <= '0;
      output_word_q   <= '0;
    end else begin
      if (req_ready_i) begin
        output_valid_q <= 1'b0;
      end
      if (head_taken) begin
        output_valid_q  <= 1'b1;
        output_header_q <= 1'b1;
        output_addr_q   <= head.slot;
        output_pasid_q  <= head.pasid;
        output_tag_q    <= head.queue_id;
      end else if (read_pending_q) begin
        output_valid_q  <= 1'b1;
        output_header_q <= 1'b0;
        output_addr_q   <= ctx_read_addr_i[AxiAddrWidth-1:6];
        output_pasid_q  <= ctx_pasid_i;
        output_tag_q    <= read_pending_queue_q;
        output_index_q  <= read_pending_index_q;
        output_word_q   <= read_word;
      end
    end
  end

  always_comb begin
    output_q           = '0;
    output_q.addr      = {output_addr_q, 6'd0};
    output_q.pasid     = output_pasid_q;
    output_q.tag       = output_tag_q;
    output_q.job       = '0;
    output_q.job_write = 1'b0;
    if (output_header_q) begin
      output_q.strb = strb_t'(2'b11);
    end else begin
      output_q.data = beat_t'(output_index_q) << (32 * output_word_q);
      output_q.strb = strb_t'(4'hF) << (4 * output_word_q);
    end
  end

  assign req_o        = output_q;
  assign req_header_o = output_header_q;
  assign req_valid_o  = output_valid_q;
  assign busy_o       = output_valid_q || head_valid || read_pending_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  push_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> push_ready);

  pending_finds_register_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> !output_valid_q);

  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ));
`endif

endmodule
