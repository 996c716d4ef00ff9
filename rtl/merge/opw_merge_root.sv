// =============================================================================
// opw_merge_root.sv : Leaf storage, record join and full-key compare
// =============================================================================

module opw_merge_root
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             flush_i,
    input  slot_lanes_t                      slot_lanes_i,
    // storage writes from the fetch
    input  logic                             store_we_i,
    input  leaf_t                            store_leaf_i,
    input  store_line_t                      store_line_i,
    input  beat_t                            store_data_i,
    output logic        [   Leaves-1:0][1:0] release_o,
    // winners from the tree, up to four codes a round
    input  logic                             narrow_i,
    input  elem_t       [RootWidth-1:0]      elem_i,
    input  logic        [RootWidth-1:0]      mask_i,
    input  logic                             end_i,
    input  logic                             elem_valid_i,
    output logic                             elem_ready_o,
    // full-key compare
    input  tie_req_t                         tie_req_i,
    input  leaf_t                            tie_node_i,
    input  logic                             tie_req_valid_i,
    output logic                             tie_req_ready_o,
    output logic                             tie_done_o,
    output leaf_t                            tie_done_node_o,
    output logic                             tie_a_first_o,
    // records to the packer
    output pack_item_t                       item_o,
    output logic                             item_valid_o,
    input  logic                             item_ready_i,
    output logic                             busy_o
);

  localparam int unsigned ItemDepth = 4;
  localparam int unsigned WindowLanes = 2 * LanesPerBeat;
  localparam int unsigned TieStages = 4;
  localparam int unsigned KeyChunks = (MaxSlotBytes - 8 - 8) / 8;

  typedef logic [SlotLanes*LaneWidth-1:0] record_t;

  // ===========================================================================
  // Storage
  // ===========================================================================

  // Every code of a round reads its own copy, so four records from four leaves
  // are joined in one cycle. The full-key compare reads copies 1 and 2, which a
  // narrow round never uses.
  logic  [StoreRowWidth-1:0]                    write_row;
  logic  [    RootWidth-1:0]                    read_enable;
  logic  [    RootWidth-1:0][StoreRowWidth-1:0] read_row_even;
  logic  [    RootWidth-1:0][StoreRowWidth-1:0] read_row_odd;
  beat_t [    RootWidth-1:0]                    rdata_even;
  beat_t [    RootWidth-1:0]                    rdata_odd;

  assign write_row = {store_leaf_i, store_line_i[StoreLineWidth-1:1]};

  for (genvar c = 0; c < RootWidth; c++) begin : g_copy
    opw_ram_1r1w #(
        .Depth(StoreRows),
        .Width(AxiDataWidth)
    ) u_even (
        .clk_i  (clk_i),
        .we_i   (store_we_i && !store_line_i[0]),
        .waddr_i(write_row),
        .wdata_i(store_data_i),
        .re_i   (read_enable[c]),
        .raddr_i(read_row_even[c]),
        .rdata_o(rdata_even[c])
    );

    opw_ram_1r1w #(
        .Depth(StoreRows),
        .Width(AxiDataWidth)
    ) u_odd (
        .clk_i  (clk_i),
        .we_i   (store_we_i && store_line_i[0]),
        .waddr_i(write_row),
        .wdata_i(store_data_i),
        .re_i   (read_enable[c]),
        .raddr_i(read_row_odd[c]),
        .rdata_o(rdata_odd[c])
    );
  end

  // Rows of the line holding a record start and of the line after it
  function automatic logic [2*StoreRowWidth-1:0] rows_of(leaf_t leaf, store_line_t line);
    logic [StoreLineWidth-2:0] even;
    even = (StoreLineWidth - 1)'((line + store_line_t'(1)) >> 1);
    return {leaf, even, leaf, line[StoreLineWidth-1:1]};
  endfunction

  // Five lanes from the two lines read, starting at the record's lane
  function automatic record_t record_of(beat_t even, beat_t odd, logic odd_first, logic [1:0] lane);
    logic [WindowLanes*LaneWidth-1:0] window;
    window = odd_first ? {even, odd} : {odd, even};
    return window[32'(lane)*LaneWidth+:SlotLanes*LaneWidth];
  endfunction

  // ===========================================================================
  // Record join
  // ===========================================================================

  tie_req_t    [          TieStages-1:0]      tie_q;
  leaf_t       [          TieStages-1:0]      tie_node_q;
  logic        [          TieStages-1:0]      tie_valid_q;
  logic                                       s1_valid_q;
  logic                                       s1_end_q;
  logic        [          RootWidth-1:0]      s1_mask_q;
  logic        [          RootWidth-1:0]      s1_odd_first_q;
  logic        [          RootWidth-1:0][1:0] s1_lane_q;
  logic                                       root_take;
  logic        [$clog2(ItemDepth+1)-1:0]      item_count;
  logic                                       item_ready;
  pack_item_t                                 item_in;
  store_line_t [             Leaves-1:0]      release_line_q;

  assign elem_ready_o = (32'(item_count) + 32'(s1_valid_q) < ItemDepth - 1) && !flush_i;
  assign root_take    = elem_valid_i && elem_ready_o;

  always_comb begin
    read_enable   = '0;
    read_row_even = '0;
    read_row_odd  = '0;
    for (int c = 0; c < int'(RootWidth); c++) begin
      if (root_take && !end_i && mask_i[c]) begin
        read_enable[c] = 1'b1;
        {read_row_even[c], read_row_odd[c]} =
            rows_of(elem_i[c].leaf, elem_i[c].lane[StoreLaneWidth-1:2]);
      end
    end
    if (tie_valid_q[0]) begin
      read_enable[1] = 1'b1;
      read_enable[2] = 1'b1;
      {read_row_even[1], read_row_odd[1]} =
          rows_of(tie_q[0].leaf_a, tie_q[0].lane_a[StoreLaneWidth-1:2]);
      {read_row_even[2], read_row_odd[2]} =
          rows_of(tie_q[0].leaf_b, tie_q[0].lane_b[StoreLaneWidth-1:2]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= root_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (root_take) begin
      s1_end_q  <= end_i;
      s1_mask_q <= mask_i;
      for (int c = 0; c < int'(RootWidth); c++) begin
        s1_odd_first_q[c] <= elem_i[c].lane[2];
        s1_lane_q[c]      <= elem_i[c].lane[1:0];
      end
    end
  end

  // A wide round only happens with one-lane records
  always_comb begin
    record_t record;
    item_in          = '0;
    item_in.end_mark = s1_end_q;
    record           = record_of(rdata_even[0], rdata_odd[0], s1_odd_first_q[0], s1_lane_q[0]);
    if (!s1_end_q) begin
      if (narrow_i) begin
        item_in.count   = slot_lanes_i;
        item_in.records = 3'd1;
        item_in.data    = record;
      end else begin
        item_in.count   = 3'($countones(s1_mask_q));
        item_in.records = 3'($countones(s1_mask_q));
        for (int c = 0; c < int'(RootWidth); c++) begin
          record = record_of(rdata_even[c], rdata_odd[c], s1_odd_first_q[c], s1_lane_q[c]);
          item_in.data[c*LaneWidth+:LaneWidth] = record[LaneWidth-1:0];
        end
      end
    end
  end

  // The item credit leaves room for a round in flight, so the push always fits
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (pack_item_t),
      .Depth(ItemDepth)
  ) u_items (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (item_in),
      .in_valid_i (s1_valid_q),
      .in_ready_o (item_ready),
      .out_data_o (item_o),
      .out_valid_o(item_valid_o),
      .out_ready_i(item_ready_i),
      .count_o    (item_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Storage lines are released once the root has read past them. Codes of one
  // leaf in a round are in storage order, so the last one decides.
  store_line_t [RootWidth-1:0] release_target;

  always_comb begin
    for (int c = 0; c < int'(RootWidth); c++) begin
      store_lane_t next_lane;
      next_lane         = elem_i[c].lane + StoreLaneWidth'(slot_lanes_i);
      release_target[c] = next_lane[StoreLaneWidth-1:2];
      if (elem_i[c].last && next_lane[1:0] != 2'd0) begin
        release_target[c] = release_target[c] + store_line_t'(1);
      end
    end
    release_o = '0;
    if (root_take && !end_i) begin
      for (int c = 0; c < int'(RootWidth); c++) begin
        if (mask_i[c]) begin
          release_o[elem_i[c].leaf] = 2'(release_target[c] - release_line_q[elem_i[c].leaf]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_line_q <= '0;
    end else if (flush_i) begin
      release_line_q <= '0;
    end else begin
      for (int l = 0; l < Leaves; l++) begin
        release_line_q[l] <= release_line_q[l] + store_line_t'(release_o[l]);
      end
    end
  end

  // Codes have done their work once a record reaches the root
  logic unused_code;
  always_comb begin
    unused_code = 1'b0;
    for (int c = 0; c < int'(RootWidth); c++) unused_code = unused_code ^ (^elem_i[c].code);
  end

  assign busy_o = s1_valid_q || item_valid_o || (tie_valid_q != '0);

  // ===========================================================================
  // Full-key compare
  // ===========================================================================

  record_t                 tie_record_a_q;
  record_t                 tie_record_b_q;
  logic    [KeyChunks-1:0] chunk_greater_q;
  logic    [KeyChunks-1:0] chunk_less_q;
  logic                    tie_a_first;

  // Key bytes 8 and up, most significant first, with the row ID masked off
  function automatic logic [KeyChunks*64-1:0] key_tail(record_t record, slot_lanes_t lanes);
    logic        [KeyChunks*64-1:0] key;
    int unsigned                    limit;
    limit = 16 * 32'(lanes) - 8;
    for (int k = 0; k < KeyChunks * 8; k++) begin
      key[KeyChunks*64-1-8*k-:8] = (k + 8 < int'(limit)) ? record[8*(k+8)+:8] : 8'd0;
    end
    return key;
  endfunction

  // One compare starts every cycle: request, storage read, record capture, then
  // the chunk compares, each a pipeline stage that carries its node
  assign tie_req_ready_o = !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tie_valid_q <= '0;
    end else if (flush_i) begin
      tie_valid_q <= '0;
    end else begin
      tie_valid_q <= {tie_valid_q[TieStages-2:0], tie_req_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    logic [KeyChunks*64-1:0] key_a;
    logic [KeyChunks*64-1:0] key_b;
    tie_q[0]    <= tie_req_i;
    tie_node_q[0] <= tie_node_i;
    for (int st = 1; st < int'(TieStages); st++) begin
      tie_q[st]      <= tie_q[st-1];
      tie_node_q[st] <= tie_node_q[st-1];
    end
    tie_record_a_q <= record_of(
        rdata_even[1], rdata_odd[1], tie_q[1].lane_a[2], tie_q[1].lane_a[1:0]
    );
    tie_record_b_q <= record_of(
        rdata_even[2], rdata_odd[2], tie_q[1].lane_b[2], tie_q[1].lane_b[1:0]
    );
    key_a = key_tail(tie_record_a_q, slot_lanes_i);
    key_b = key_tail(tie_record_b_q, slot_lanes_i);
    for (int c = 0; c < KeyChunks; c++) begin
      chunk_greater_q[c] <= key_a[KeyChunks*64-1-64*c-:64] > key_b[KeyChunks*64-1-64*c-:64];
      chunk_less_q[c]    <= key_a[KeyChunks*64-1-64*c-:64] < key_b[KeyChunks*64-1-64*c-:64];
    end
  end

  // Equal keys go out in rank order
  always_comb begin
    tie_a_first = rank_of(tie_q[TieStages-1].leaf_a) < rank_of(tie_q[TieStages-1].leaf_b);
    for (int c = KeyChunks - 1; c >= 0; c--) begin
      if (chunk_greater_q[c]) tie_a_first = 1'b0;
      if (chunk_less_q[c]) tie_a_first = 1'b1;
    end
  end

  assign tie_done_o      = tie_valid_q[TieStages-1];
  assign tie_done_node_o = tie_node_q[TieStages-1];
  assign tie_a_first_o   = tie_a_first;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  item_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> item_ready);

`endif

endmodule
