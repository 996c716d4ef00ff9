// =============================================================================
// opw_merge_join.sv : Storage reads and record join at the tree root
// =============================================================================

module opw_merge_join
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                               clk_i,
    input  logic                                               rst_sync_ni,
    input  logic                                               flush_next_i,
    input  slot_lanes_t                                        slot_lanes_i,
    output logic        [       Leaves-1:0][              1:0] release_o,
    // line reads of the leaf codes, on copy 3
    input  logic                                               code_read_i,
    input  logic        [StoreRowWidth-1:0]                    code_read_even_i,
    input  logic        [StoreRowWidth-1:0]                    code_read_odd_i,
    // full-key compare reads, on copies 1 and 2
    input  logic                                               tie_read_i,
    input  logic        [              1:0][StoreRowWidth-1:0] tie_read_even_i,
    input  logic        [              1:0][StoreRowWidth-1:0] tie_read_odd_i,
    input  logic                                               tie_busy_i,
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
    // records to the packer
    output pack_item_t                                         item_o,
    output logic                                               item_valid_o,
    input  logic                                               item_ready_i,
    output logic                                               busy_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  logic flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_i <= 1'b0;
    else flush_i <= flush_next_i;
  end

  localparam int unsigned ItemDepth = 6;
  localparam int unsigned WindowLanes = 2 * LanesPerBeat;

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


  // ===========================================================================
  // Record join
  // ===========================================================================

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
    if (tie_read_i) begin
      read_enable[1]   = 1'b1;
      read_enable[2]   = 1'b1;
      read_row_even[1] = tie_read_even_i[0];
      read_row_odd[1]  = tie_read_odd_i[0];
      read_row_even[2] = tie_read_even_i[1];
      read_row_odd[2]  = tie_read_odd_i[1];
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

  assign busy_o = s1_valid_q || s2_valid_q || item_valid_o || tie_busy_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  code_read_narrow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) code_read_i |-> narrow_i);

  item_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> item_ready);

  // A narrow round reads copy 0 only, so it never meets the compare reads
  tie_reads_narrow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tie_read_i && root_take && !end_i |-> narrow_i);
`endif

endmodule
