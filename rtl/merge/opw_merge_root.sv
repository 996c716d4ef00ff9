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
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               flush_i,
    input  slot_lanes_t                                        slot_lanes_i,
    output logic        [       Leaves-1:0][              1:0] release_o,
    // line reads of the leaf codes, on copy 3
    input  logic                                               code_read_i,
    input  logic        [StoreRowWidth-1:0]                    code_read_even_i,
    input  logic        [StoreRowWidth-1:0]                    code_read_odd_i,
    // storage copy reads, data two cycles after the request
    output logic        [    RootWidth-1:0]                    read_enable_o,
    output logic        [    RootWidth-1:0][StoreRowWidth-1:0] read_even_o,
    output logic        [    RootWidth-1:0][StoreRowWidth-1:0] read_odd_o,
    input  beat_t       [    RootWidth-1:0]                    read_even_data_i,
    input  beat_t       [    RootWidth-1:0]                    read_odd_data_i,
    // winners from the tree, up to four codes a round
    input  logic                                               narrow_i,
    input  elem_t       [    RootWidth-1:0]                    elem_i,
    input  logic        [    RootWidth-1:0]                    mask_i,
    input  logic                                               end_i,
    input  logic                                               elem_valid_i,
    output logic                                               elem_ready_o,
    // full-key compare
    input  tie_req_t                                           tie_req_i,
    input  leaf_t                                              tie_node_i,
    input  logic                                               tie_req_valid_i,
    output logic                                               tie_req_ready_o,
    output logic                                               tie_done_o,
    output leaf_t                                              tie_done_node_o,
    output logic                                               tie_a_first_o,
    output code_t                                              tie_code_o,
    // records to the packer
    output pack_item_t                                         item_o,
    output logic                                               item_valid_o,
    input  logic                                               item_ready_i,
    output logic                                               busy_o
);

  localparam int unsigned ItemDepth = 6;
  localparam int unsigned WindowLanes = 2 * LanesPerBeat;
  localparam int unsigned TieStages = 5;

  typedef logic [SlotLanes*LaneWidth-1:0] record_t;

  // ===========================================================================
  // Storage
  // ===========================================================================

  // Every code of a round reads its own copy, so four records from four leaves
  // are joined in one cycle. The full-key compare reads copies 1 and 2 and the
  // leaf codes copy 3, which a narrow round never uses.
  logic  [RootWidth-1:0]                    read_enable;
  logic  [RootWidth-1:0][StoreRowWidth-1:0] read_row_even;
  logic  [RootWidth-1:0][StoreRowWidth-1:0] read_row_odd;
  beat_t [RootWidth-1:0]                    rdata_even;
  beat_t [RootWidth-1:0]                    rdata_odd;

  assign read_enable_o = read_enable;
  assign read_even_o   = read_row_even;
  assign read_odd_o    = read_row_odd;
  assign rdata_even    = read_even_data_i;
  assign rdata_odd     = read_odd_data_i;

  // Five lanes from the two lines read, starting at the record's lane
  function automatic record_t record_of(beat_t even, beat_t odd, logic odd_first, logic [1:0] lane);
    logic [WindowLanes*LaneWidth-1:0] window;
    window = odd_first ? {even, odd} : {odd, even};
    return window[32'(lane)*LaneWidth+:SlotLanes*LaneWidth];
  endfunction

  // Key bytes of a record, row ID included
  function automatic key_t key_of(beat_t even, beat_t odd, logic odd_first, logic [1:0] lane);
    logic [WindowLanes*LaneWidth-1:0] window;
    window = odd_first ? {even, odd} : {odd, even};
    return window[32'(lane)*LaneWidth+:KeyBytes*8];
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
  logic                                       s2_valid_q;
  logic                                       s2_end_q;
  logic        [          RootWidth-1:0]      s2_mask_q;
  logic        [          RootWidth-1:0]      s2_odd_first_q;
  logic        [          RootWidth-1:0][1:0] s2_lane_q;
  logic                                       root_take;
  logic        [$clog2(ItemDepth+1)-1:0]      item_count;
  logic                                       item_ready;
  pack_item_t                                 item_in;
  store_line_t [             Leaves-1:0]      release_line_q;

  assign elem_ready_o = (32'(item_count) + 32'(s1_valid_q) + 32'(s2_valid_q) < ItemDepth - 1) &&
      !flush_i;
  assign root_take = elem_valid_i && elem_ready_o;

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
    if (narrow_i && code_read_i) begin
      read_enable[3]   = 1'b1;
      read_row_even[3] = code_read_even_i;
      read_row_odd[3]  = code_read_odd_i;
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
      s2_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= root_take;
      s2_valid_q <= s1_valid_q;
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
    if (s1_valid_q) begin
      s2_end_q       <= s1_end_q;
      s2_mask_q      <= s1_mask_q;
      s2_odd_first_q <= s1_odd_first_q;
      s2_lane_q      <= s1_lane_q;
    end
  end

  // A wide round only happens with one-lane records
  always_comb begin
    record_t record;
    item_in          = '0;
    item_in.end_mark = s2_end_q;
    record           = record_of(rdata_even[0], rdata_odd[0], s2_odd_first_q[0], s2_lane_q[0]);
    if (!s2_end_q) begin
      if (narrow_i) begin
        item_in.count   = slot_lanes_i;
        item_in.records = 3'd1;
        item_in.data    = record;
      end else begin
        item_in.count   = 3'($countones(s2_mask_q));
        item_in.records = 3'($countones(s2_mask_q));
        for (int c = 0; c < int'(RootWidth); c++) begin
          record = record_of(rdata_even[c], rdata_odd[c], s2_odd_first_q[c], s2_lane_q[c]);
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
      .in_valid_i (s2_valid_q),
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

  assign busy_o = s1_valid_q || s2_valid_q || item_valid_o || (tie_valid_q != '0);

  // ===========================================================================
  // Full-key compare
  // ===========================================================================

  key_t         tie_key_a_q;
  key_t         tie_key_b_q;
  logic         tie_differ_q;
  chunk_index_t tie_index_q;
  value_t       tie_value_a_q;
  value_t       tie_value_b_q;
  logic         tie_a_less;
  logic         tie_a_first;

  // One compare starts every cycle: request, two cycles of storage read,
  // record capture, then the first chunk that differs, each a pipeline stage
  // that carries its node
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
    key_t         key_a;
    key_t         key_b;
    logic         differ;
    chunk_index_t index;
    tie_q[0]    <= tie_req_i;
    tie_node_q[0] <= tie_node_i;
    for (int st = 1; st < int'(TieStages); st++) begin
      tie_q[st]      <= tie_q[st-1];
      tie_node_q[st] <= tie_node_q[st-1];
    end
    tie_key_a_q <= key_of(rdata_even[1], rdata_odd[1], tie_q[2].lane_a[2], tie_q[2].lane_a[1:0]);
    tie_key_b_q <= key_of(rdata_even[2], rdata_odd[2], tie_q[2].lane_b[2], tie_q[2].lane_b[1:0]);

    // First chunk that differs
    key_a  = record_key(tie_key_a_q, slot_lanes_i);
    key_b  = record_key(tie_key_b_q, slot_lanes_i);
    differ = 1'b0;
    index  = '0;
    for (int c = KeyChunks - 1; c >= 0; c--) begin
      if (key_chunk(key_a, c) != key_chunk(key_b, c)) begin
        differ = 1'b1;
        index  = chunk_index_t'(c);
      end
    end
    tie_differ_q  <= differ;
    tie_index_q   <= index;
    tie_value_a_q <= key_chunk(key_a, 32'(index));
    tie_value_b_q <= key_chunk(key_b, 32'(index));
  end

  // Equal keys go out in rank order. The loser's new code is taken against
  // the winner, whose key it then follows.
  assign tie_a_less = tie_value_a_q < tie_value_b_q;

  always_comb begin
    tie_a_first = rank_of(tie_q[TieStages-1].leaf_a) < rank_of(tie_q[TieStages-1].leaf_b);
    tie_code_o  = '0;
    if (tie_differ_q) begin
      tie_a_first = tie_a_less;
      tie_code_o  = chunk_code(tie_index_q, tie_a_less ? tie_value_b_q : tie_value_a_q);
    end
  end

  assign tie_done_o      = tie_valid_q[TieStages-1];
  assign tie_done_node_o = tie_node_q[TieStages-1];
  assign tie_a_first_o   = tie_a_first;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  code_read_narrow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) code_read_i |-> narrow_i);

  item_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> item_ready);

`endif

endmodule
