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
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                flush_i,
    input  slot_lanes_t                         slot_lanes_i,
    // storage writes from the fetch
    input  logic                                store_we_i,
    input  leaf_t                               store_leaf_i,
    input  store_line_t                         store_line_i,
    input  beat_t                               store_data_i,
    output logic        [      Leaves-1:0][1:0] release_o,
    input  logic        [LanesPerBeat-1:0]      store_start_mask_i,
    input  logic                                store_spill_i,
    input  logic                                store_run_first_i,
    output code_t       [LanesPerBeat-1:0]      line_codes_o,
    // winners from the tree, up to four codes a round
    input  logic                                narrow_i,
    input  elem_t       [   RootWidth-1:0]      elem_i,
    input  logic        [   RootWidth-1:0]      mask_i,
    input  logic                                end_i,
    input  logic                                elem_valid_i,
    output logic                                elem_ready_o,
    // full-key compare
    input  tie_req_t                            tie_req_i,
    input  leaf_t                               tie_node_i,
    input  logic                                tie_req_valid_i,
    output logic                                tie_req_ready_o,
    output logic                                tie_done_o,
    output leaf_t                               tie_done_node_o,
    output logic                                tie_a_first_o,
    output code_t                               tie_code_o,
    // records to the packer
    output pack_item_t                          item_o,
    output logic                                item_valid_o,
    input  logic                                item_ready_i,
    output logic                                busy_o
);

  localparam int unsigned ItemDepth = 4;
  localparam int unsigned WindowLanes = 2 * LanesPerBeat;
  localparam int unsigned TieStages = 4;
  localparam int unsigned CodeWindowBits = WindowLanes * LaneWidth + KeyBytes * 8;

  typedef logic [SlotLanes*LaneWidth-1:0] record_t;

  // ===========================================================================
  // Storage
  // ===========================================================================

  // Every code of a round reads its own copy, so four records from four leaves
  // are joined in one cycle. The full-key compare reads copies 1 and 2 and the
  // leaf codes copy 3, which a narrow round never uses.
  logic  [StoreRowWidth-1:0]                    write_row;
  logic  [    RootWidth-1:0]                    read_enable;
  logic  [    RootWidth-1:0][StoreRowWidth-1:0] read_row_even;
  logic  [    RootWidth-1:0][StoreRowWidth-1:0] read_row_odd;
  beat_t [    RootWidth-1:0]                    rdata_even;
  beat_t [    RootWidth-1:0]                    rdata_odd;

  assign write_row = {store_leaf_i, store_line_i[StoreLineWidth-1:1]};

  logic        line_read;
  store_line_t line_before;
  beat_t       line_data;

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
  // Leaf codes
  // ===========================================================================

  // Records left open at the end of a line, and runs with no record complete
  // yet. The first record of a run is coded against no key, even when it
  // completes only in the second line.
  logic [Leaves-1:0]      open_q;
  logic [Leaves-1:0][1:0] open_lane_q;
  logic [Leaves-1:0]      fresh_q;
  logic [       1:0]      last_start;
  logic                   line_fresh;
  logic                   line_completes;

  always_comb begin
    last_start     = '0;
    line_completes = open_q[store_leaf_i] && !store_run_first_i;
    for (int j = 0; j < LanesPerBeat; j++) begin
      if (store_start_mask_i[j]) last_start = 2'(j);
      if (store_start_mask_i[j] && j + 32'(slot_lanes_i) <= LanesPerBeat) line_completes = 1'b1;
    end
    line_fresh = store_run_first_i || fresh_q[store_leaf_i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      open_lane_q <= '0;
      fresh_q     <= '0;
    end else if (flush_i) begin
      open_q  <= '0;
      fresh_q <= '0;
    end else if (store_we_i) begin
      open_q[store_leaf_i]      <= store_spill_i;
      open_lane_q[store_leaf_i] <= last_start;
      fresh_q[store_leaf_i]     <= line_fresh && !line_completes;
    end
  end

  // ===========================================================================
  // Leaf code stage
  // ===========================================================================

  logic                     code_valid_q;
  leaf_t                    code_leaf_q;
  beat_t                    code_data_q;
  logic  [LanesPerBeat-1:0] code_start_mask_q;
  logic                     code_first_q;
  logic                     code_open_q;
  logic  [             1:0] code_open_lane_q;

  key_t                     last_key_ram;
  logic                     last_key_we;
  key_t                     last_key_next;
  logic                     forward_valid_q;
  leaf_t                    forward_leaf_q;
  key_t                     forward_key_q;

  assign line_read   = store_we_i && narrow_i && open_q[store_leaf_i];
  assign line_before = store_line_i - store_line_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_valid_q <= 1'b0;
    end else if (flush_i) begin
      code_valid_q <= 1'b0;
    end else begin
      code_valid_q <= store_we_i && narrow_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_we_i && narrow_i) begin
      code_leaf_q       <= store_leaf_i;
      code_data_q       <= store_data_i;
      code_start_mask_q <= store_start_mask_i;
      code_first_q      <= line_fresh;
      code_open_q       <= open_q[store_leaf_i] && !store_run_first_i;
      code_open_lane_q  <= open_lane_q[store_leaf_i];
    end
  end

  // Last key of every leaf run
  opw_ram_1r1w #(
      .Depth(Leaves),
      .Width(KeyBytes * 8)
  ) u_last_key (
      .clk_i  (clk_i),
      .we_i   (last_key_we),
      .waddr_i(code_leaf_q),
      .wdata_i(last_key_next),
      .re_i   (store_we_i && narrow_i),
      .raddr_i(store_leaf_i),
      .rdata_o(last_key_ram)
  );

  // Lanes 0 to 3 hold the line before, lanes 4 to 7 this line. A record that
  // completes here lies inside the window, and the zeros above it only fill
  // the slice of a record near the top.
  logic  [CodeWindowBits-1:0] code_window;
  key_t                       base_key;
  logic                       first_valid;
  logic                       second_valid;
  logic  [               2:0] first_lane;
  logic  [               2:0] second_lane;
  key_t                       first_key;
  key_t                       second_key;
  code_t                      first_code;
  code_t                      second_code;

  assign code_window = {(KeyBytes * 8)'(0), code_data_q, line_data};
  assign base_key = (forward_valid_q && forward_leaf_q == code_leaf_q) ? forward_key_q : last_key_ram;

  // Records completed in this line, in order: the one left open, then those
  // that start and end here. Keys over 8 bytes take two lanes or more, so at
  // most two complete in a line.
  always_comb begin
    logic found;
    first_valid  = 1'b0;
    second_valid = 1'b0;
    first_lane   = '0;
    second_lane  = '0;
    found        = 1'b0;
    if (code_open_q) begin
      first_valid = 1'b1;
      first_lane  = {1'b0, code_open_lane_q};
      found       = 1'b1;
    end
    for (int j = 0; j < LanesPerBeat; j++) begin
      if (code_start_mask_q[j] && (j + 32'(slot_lanes_i) <= LanesPerBeat)) begin
        if (!found) begin
          first_valid = 1'b1;
          first_lane  = 3'(LanesPerBeat + j);
          found       = 1'b1;
        end else if (!second_valid) begin
          second_valid = 1'b1;
          second_lane  = 3'(LanesPerBeat + j);
        end
      end
    end
  end

  assign first_key = record_key(code_window[32'(first_lane)*LaneWidth+:KeyBytes*8], slot_lanes_i);
  assign second_key = record_key(code_window[32'(second_lane)*LaneWidth+:KeyBytes*8], slot_lanes_i);
  assign first_code = offset_code(base_key, first_key, code_first_q);
  assign second_code = offset_code(first_key, second_key, 1'b0);

  assign last_key_we = code_valid_q && narrow_i && first_valid;
  assign last_key_next = second_valid ? second_key : first_key;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_valid_q <= 1'b0;
    end else if (flush_i) begin
      forward_valid_q <= 1'b0;
    end else begin
      forward_valid_q <= last_key_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_key_we) begin
      forward_leaf_q <= code_leaf_q;
      forward_key_q  <= last_key_next;
    end
  end

  // The code of the record left open goes in lane 0, which that record
  // covers, so it is never a start
  always_comb begin
    line_codes_o = '0;
    for (int j = 0; j < LanesPerBeat; j++) begin
      if (first_valid && first_lane == 3'(LanesPerBeat + j)) begin
        line_codes_o[j] = first_code;
      end else if (second_valid && second_lane == 3'(LanesPerBeat + j)) begin
        line_codes_o[j] = second_code;
      end
    end
    if (code_open_q) line_codes_o[0] = first_code;
  end

  logic line_odd_q;

  always_ff @(posedge clk_i) begin
    if (line_read) line_odd_q <= line_before[0];
  end

  assign line_data = line_odd_q ? rdata_odd[3] : rdata_even[3];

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
    if (narrow_i && line_read) begin
      read_enable[3] = 1'b1;
      {read_row_even[3], read_row_odd[3]} = rows_of(store_leaf_i, line_before);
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

  key_t         tie_key_a_q;
  key_t         tie_key_b_q;
  logic         tie_differ_q;
  chunk_index_t tie_index_q;
  value_t       tie_value_a_q;
  value_t       tie_value_b_q;
  logic         tie_a_less;
  logic         tie_a_first;

  // One compare starts every cycle: request, storage read, record capture, then
  // the first chunk that differs, each a pipeline stage that carries its node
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
    tie_key_a_q <= key_of(rdata_even[1], rdata_odd[1], tie_q[1].lane_a[2], tie_q[1].lane_a[1:0]);
    tie_key_b_q <= key_of(rdata_even[2], rdata_odd[2], tie_q[1].lane_b[2], tie_q[1].lane_b[1:0]);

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
  spill_only_long :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_we_i && store_spill_i |-> narrow_i);

  no_open_at_run_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_we_i && store_run_first_i && narrow_i |-> !open_q[store_leaf_i]);

  item_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> item_ready);

`endif

endmodule
