// =============================================================================
// opw_bsort_refine.sv : Tie-break rounds on later key words
// =============================================================================

module opw_bsort_refine
  import opw_pkg::*;
  import opw_bsort_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_sync_ni,
    input  logic                                               flush_next_i,
    input  logic        [              2:0]                    lanes_per_record_i,
    input  logic        [              3:0]                    key_words_i,
    input  logic        [StoreRowWidth-1:0]                    first_row_i,
    // merged groups from the network, new and re-sorted
    input  group_row_t                                         result_i,
    input  logic                                               result_valid_i,
    input  logic                                               again_valid_i,
    // lane store reads, all replicas together
    input  logic                                               writer_read_i,
    output logic                                               store_read_o,
    output logic        [     Replicas-1:0][StoreRowWidth-1:0] store_row_o,
    input  beat_t       [     Replicas-1:0]                    store_data_i,
    output logic                                               store_busy_o,
    // groups waiting for the rounds
    output held_group_t                                        hold_o,
    output logic                                               hold_valid_o,
    input  logic                                               hold_ready_i,
    input  held_group_t                                        held_i,
    input  logic                                               held_valid_i,
    output logic                                               held_ready_o,
    // passes back into the network
    output logic                                               issue_valid_o,
    output logic                                               issue_high_o,
    output net_row_t                                           issue_data_o,
    input  logic                                               issue_ready_i,
    // final order
    output perm_t                                              perm_o,
    output logic                                               perm_valid_o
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

  localparam int unsigned ReadBatches = GroupRecords / Replicas;
  localparam int unsigned BatchWidth = $clog2(ReadBatches + 1);
  localparam int unsigned LaneSelWidth = 2;

  typedef logic [StoreRowWidth-1:0] row_t;

  typedef enum logic [2:0] {
    RefineIdle,
    RefineCheck,
    RefineRead,
    RefineIssueLow,
    RefineIssueHigh,
    RefineSort,
    RefineSpare
  } refine_state_e;

  // ===========================================================================
  // Tie check
  // ===========================================================================

  // Records whose words so far are equal share a label, which is the rank of
  // the first record of their segment. The group is then sorted again on the
  // next key word, read from the lane store, below that label. A word that
  // splits no segment leaves the order as it is, so that round skips the
  // network and goes on to the next word.
  refine_state_e                    state_q;
  group_row_t                       group_q;
  row_t                             row_q;
  logic          [             3:0] round_q;
  logic                             unsorted_q;
  logic          [GroupRecords-1:0] boundary;
  logic          [GroupRecords-1:0] boundary_q;
  logic          [GroupRecords-1:0] pad;
  logic                             tie;
  logic                             split;
  logic                             final_round;
  logic                             issue;

  always_comb begin
    boundary[0] = 1'b1;
    pad[0]      = group_q[0].pad;
    tie         = 1'b0;
    for (int i = 1; i < GroupRecords; i++) begin
      boundary[i] = {group_q[i].label, group_q[i].word} != {group_q[i-1].label, group_q[i-1].word};
      pad[i]      = group_q[i].pad;
      if (!boundary[i] && !group_q[i].pad) tie = 1'b1;
    end
  end

  assign split = unsorted_q && ((boundary & ~boundary_q & ~pad) != '0);
  assign final_round = (state_q == RefineCheck) && !split &&
      (!tie || (round_q + 4'd1 >= key_words_i));
  assign issue_valid_o = (state_q == RefineIssueLow) || (state_q == RefineIssueHigh);
  assign issue_high_o = (state_q == RefineIssueHigh);
  assign issue_data_o = issue_high_o ? group_q[NetWays+:NetWays] : group_q[0+:NetWays];
  assign issue = issue_valid_o && issue_ready_i;

  // ===========================================================================
  // Groups waiting for the rounds
  // ===========================================================================

  held_group_t held;
  logic        held_valid;
  logic        take;
  logic        hold;
  logic        load;

  always_comb begin
    hold_o.first_row = first_row_i;
    for (int i = 0; i < GroupRecords; i++) begin
      hold_o.perm[i] = result_i[i].pos;
      hold_o.pad[i]  = result_i[i].pad;
    end
  end

  assign held         = held_i;
  assign held_valid   = held_valid_i;

  // A new group goes straight into the rounds when they are free and no
  // earlier group waits, so groups keep their order
  assign take         = result_valid_i && !held_valid && ((state_q == RefineIdle) || final_round);
  assign hold         = result_valid_i && !take;
  assign load         = (state_q == RefineIdle) && held_valid;

  assign hold_valid_o = hold;
  assign held_ready_o = load;

  always_comb begin
    for (int i = 0; i < GroupRecords; i++) perm_o[i] = group_q[i].pos;
  end

  assign perm_valid_o = final_round;

  // ===========================================================================
  // Word reads
  // ===========================================================================

  logic [  BatchWidth-1:0]                      batch_q;
  logic [  BatchWidth-1:0]                      data_batch_q;
  logic                                         data_pending_q;
  logic [    Replicas-1:0][   LaneSelWidth-1:0] data_sel_q;
  logic [  LabelWidth-1:0]                      label_carry_q;
  logic [    Replicas-1:0][     LabelWidth-1:0] next_label;
  logic [    Replicas-1:0][SourceLaneWidth-1:0] source;
  logic [    Replicas-1:0][   KeyWordWidth-1:0] word;
  logic [    Replicas-1:0][   KeyWordWidth-1:0] odd_word;

  // A read of an even word also keeps the odd word of the same lane, by
  // rank. It serves the next round only if no sort has moved the ranks since.
  logic [GroupRecords-1:0][   KeyWordWidth-1:0] spare_q;
  logic                                         spare_valid_q;
  logic                                         use_spare;
  logic [GroupRecords-1:0][     LabelWidth-1:0] segment_label;

  // The writer holds its line issue while the rounds read, and a writer read
  // already under way still wins the port
  assign store_read_o = (state_q == RefineRead) && (batch_q != BatchWidth'(ReadBatches)) &&
      !writer_read_i;
  assign store_busy_o = (state_q == RefineRead);

  always_comb begin
    for (int j = 0; j < Replicas; j++) begin
      source[j] = SourceLaneWidth'(group_q[batch_q[2:0]*Replicas+j].pos) *
          SourceLaneWidth'(lanes_per_record_i) + SourceLaneWidth'(round_q >> 1);
      store_row_o[j] = row_q + row_t'(source[j] >> LaneSelWidth);
    end
  end

  always_comb begin
    logic [LabelWidth-1:0] carry;
    carry = label_carry_q;
    for (int j = 0; j < Replicas; j++) begin
      logic [PosWidth-1:0] index;
      index         = PosWidth'(data_batch_q[2:0] * Replicas + j);
      next_label[j] = boundary_q[index] ? index : carry;
      carry         = next_label[j];
    end
  end

  always_comb begin
    for (int j = 0; j < Replicas; j++) begin
      word[j] =
          byte_swap(store_data_i[j][data_sel_q[j]*LaneWidth+round_q[0]*KeyWordWidth+:KeyWordWidth]);
      odd_word[j] = byte_swap(store_data_i[j][data_sel_q[j]*LaneWidth+KeyWordWidth+:KeyWordWidth]);
    end
  end

  assign use_spare = spare_valid_q && !round_q[0];

  // Labels of the whole group at once. The round read before a spare round
  // may have been the first word of a waiting group, whose labels are still
  // zero, so they are set again from the segments.
  always_comb begin
    logic [LabelWidth-1:0] start;
    start = '0;
    for (int i = 0; i < GroupRecords; i++) begin
      if (boundary_q[i]) start = LabelWidth'(i);
      segment_label[i] = start;
    end
  end

  // ===========================================================================
  // Round sequence
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= RefineIdle;
      round_q        <= '0;
      unsorted_q     <= 1'b0;
      spare_valid_q  <= 1'b0;
      boundary_q     <= '0;
      batch_q        <= '0;
      data_batch_q   <= '0;
      data_pending_q <= 1'b0;
      data_sel_q     <= '0;
      label_carry_q  <= '0;
    end else if (flush_i) begin
      state_q        <= RefineIdle;
      round_q        <= '0;
      unsorted_q     <= 1'b0;
      spare_valid_q  <= 1'b0;
      data_pending_q <= 1'b0;
    end else begin
      data_pending_q <= store_read_o;
      if (store_read_o) begin
        data_batch_q <= batch_q;
        batch_q      <= batch_q + 1'b1;
        for (int j = 0; j < Replicas; j++) data_sel_q[j] <= source[j][LaneSelWidth-1:0];
      end

      case (state_q)
        RefineIdle: begin
          spare_valid_q <= 1'b0;
          if (take) begin
            state_q    <= RefineCheck;
            round_q    <= '0;
            unsorted_q <= 1'b0;
          end else if (load) begin
            state_q       <= RefineRead;
            round_q       <= '0;
            unsorted_q    <= 1'b0;
            boundary_q    <= GroupRecords'(1);
            batch_q       <= '0;
            label_carry_q <= '0;
          end
        end
        RefineSort: begin
          if (again_valid_i) state_q <= RefineCheck;
        end
        RefineCheck: begin
          if (split) begin
            state_q       <= RefineIssueLow;
            unsorted_q    <= 1'b0;
            spare_valid_q <= 1'b0;
          end else if (final_round && take) begin
            round_q       <= '0;
            unsorted_q    <= 1'b0;
            spare_valid_q <= 1'b0;
          end else if (final_round) begin
            state_q       <= RefineIdle;
            round_q       <= '0;
            spare_valid_q <= 1'b0;
          end else begin
            state_q       <= use_spare ? RefineSpare : RefineRead;
            round_q       <= round_q + 4'd1;
            unsorted_q    <= 1'b1;
            spare_valid_q <= 1'b0;
            boundary_q    <= boundary;
            batch_q       <= '0;
            label_carry_q <= '0;
          end
        end
        RefineRead: begin
          if (data_pending_q && data_batch_q == BatchWidth'(ReadBatches - 1)) begin
            state_q       <= RefineCheck;
            spare_valid_q <= !round_q[0];
          end
        end
        RefineSpare: state_q <= RefineCheck;
        RefineIssueLow: if (issue) state_q <= RefineIssueHigh;
        RefineIssueHigh: if (issue) state_q <= RefineSort;
        default: state_q <= RefineIdle;
      endcase

      if (data_pending_q) label_carry_q <= next_label[Replicas-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else if (take) begin
      row_q <= first_row_i;
    end else if (load) begin
      row_q <= held.first_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_pending_q && !round_q[0]) begin
      for (int j = 0; j < Replicas; j++) spare_q[data_batch_q[2:0]*Replicas+j] <= odd_word[j];
    end
  end

  // Padding keeps its word of all ones and sorts last in every round
  always_ff @(posedge clk_i) begin
    if (take || again_valid_i) begin
      group_q <= result_i;
    end else if (load) begin
      for (int i = 0; i < GroupRecords; i++) begin
        group_q[i].pad   <= held.pad[i];
        group_q[i].label <= '0;
        group_q[i].word  <= '1;
        group_q[i].pos   <= held.perm[i];
      end
    end else if (state_q == RefineSpare) begin
      for (int i = 0; i < GroupRecords; i++) begin
        if (!group_q[i].pad) begin
          group_q[i].word  <= spare_q[i];
          group_q[i].label <= segment_label[i];
        end
      end
    end else if (data_pending_q) begin
      for (int j = 0; j < Replicas; j++) begin
        if (!group_q[data_batch_q[2:0]*Replicas+j].pad) begin
          group_q[data_batch_q[2:0]*Replicas+j].word  <= word[j];
          group_q[data_batch_q[2:0]*Replicas+j].label <= next_label[j];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  again_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) again_valid_i |-> state_q == RefineSort);

  held_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |-> hold_ready_i);

  spare_for_odd_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == RefineSpare |-> round_q[0]);

  no_read_while_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_pending_q |-> state_q == RefineRead);

  issue_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      issue_valid_o && !issue_ready_i |=> issue_valid_o && $stable(
      issue_data_o
  ));
`endif

endmodule
