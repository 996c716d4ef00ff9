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
    input  queue_id_t push_queue_i,
    input  index_t    push_index_i,
    input  logic      push_valid_i,
    output logic      room_o,

    input logic   [NumQueues-1:0]      read_dirty_i,
    input index_t [NumQueues-1:0]      read_index_i,
    input addr_t  [NumQueues-1:0]      base_i,
    input addr_t  [NumQueues-1:0]      read_addr_i,
    input logic   [NumQueues-1:0][4:0] size_log2_i,
    input pasid_t [NumQueues-1:0]      pasid_i,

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
  localparam int unsigned SlotOffsetWidth = 16 + 6;

  typedef struct packed {
    queue_id_t queue_id;
    index_t    index;
  } release_t;

  release_t                  push;
  release_t                  head;
  logic                      head_valid;
  logic                      head_taken;
  logic                      push_ready;
  logic     [CountWidth-1:0] count;

  assign push.queue_id = push_queue_i;
  assign push.index = push_index_i;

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

  logic                               output_valid_q;
  logic                               output_header_q;
  wr_ctrl_req_t                       output_q;
  logic                               output_free;
  logic                               arb_valid;
  logic         [  QueueSelWidth-1:0] arb_index;
  logic         [      NumQueues-1:0] arb_ready_unused;
  logic                               arb_data_unused;
  queue_id_t                          read_queue;
  logic         [SlotOffsetWidth-1:0] slot_offset;
  index_t                             slot_mask;
  logic         [                3:0] read_word;

  assign output_free = !output_valid_q || req_ready_i;

  // Header releases go first, so a read-index write never waits behind the
  // release that would make it dirty again.
  assign head_taken  = output_free && head_valid;

  opw_rr_arb #(
      .T(logic),
      .N(NumQueues)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i ('0),
      .req_valid_i(read_dirty_i & {NumQueues{output_free && !head_valid}}),
      .req_ready_o(arb_ready_unused),
      .out_data_o (arb_data_unused),
      .out_valid_o(arb_valid),
      .out_ready_i(output_free && !head_valid),
      .out_index_o(arb_index)
  );

  assign read_queue         = queue_id_t'(arb_index);
  assign read_issue_valid_o = output_free && !head_valid && arb_valid;
  assign read_issue_queue_o = read_queue;

  always_comb begin
    slot_mask   = (index_t'(1) << size_log2_i[head.queue_id]) - 1'b1;
    slot_offset = SlotOffsetWidth'({head.index & slot_mask, 6'd0});
    read_word   = read_addr_i[read_queue][5:2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_valid_q  <= 1'b0;
      output_header_q <= 1'b0;
      output_q        <= '0;
    end else begin
      if (req_ready_i) begin
        output_valid_q <= 1'b0;
      end
      if (head_taken) begin
        output_valid_q     <= 1'b1;
        output_header_q    <= 1'b1;
        output_q.addr      <= base_i[head.queue_id] + addr_t'(slot_offset);
        output_q.data      <= '0;
        output_q.strb      <= strb_t'(2'b11);
        output_q.pasid     <= pasid_i[head.queue_id];
        output_q.job       <= '0;
        output_q.job_write <= 1'b0;
        output_q.tag       <= head.queue_id;
      end else if (read_issue_valid_o) begin
        output_valid_q     <= 1'b1;
        output_header_q    <= 1'b0;
        output_q.addr      <= {read_addr_i[read_queue][AxiAddrWidth-1:6], 6'd0};
        output_q.data      <= beat_t'(read_index_i[read_queue]) << (32 * read_word);
        output_q.strb      <= strb_t'(4'hF) << (4 * read_word);
        output_q.pasid     <= pasid_i[read_queue];
        output_q.job       <= '0;
        output_q.job_write <= 1'b0;
        output_q.tag       <= read_queue;
      end
    end
  end

  assign req_o        = output_q;
  assign req_header_o = output_header_q;
  assign req_valid_o  = output_valid_q;
  assign busy_o       = output_valid_q || head_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  push_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> push_ready);

  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ));
`endif

endmodule
