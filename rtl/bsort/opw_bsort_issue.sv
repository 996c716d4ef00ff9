// =============================================================================
// opw_bsort_issue.sv : Network pass issue, merge layer and order queue
// =============================================================================

module opw_bsort_issue
  import opw_pkg::*;
  import opw_bsort_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_sync_ni,
    input  logic                           flush_next_i,
    input  logic                           start_next_i,
    input  logic                           long_i,
    // staged halves
    input  logic                           stage_valid_i,
    input  logic                           stage_high_i,
    input  logic                           stage_pair_i,
    input  net_row_t                       stage_row_i,
    input  logic       [StoreRowWidth-1:0] stage_first_row_i,
    output logic                           stage_issue_o,
    // sorting network
    output logic                           net_valid_o,
    output net_tag_t                       net_tag_o,
    output net_row_t                       net_data_o,
    input  logic                           net_valid_i,
    input  net_tag_t                       net_tag_i,
    input  net_row_t                       net_data_i,
    // tie-break rounds
    output group_row_t                     merged_o,
    output logic                           merged_long_o,
    output logic                           merged_again_o,
    output logic       [StoreRowWidth-1:0] sort_first_row_o,
    input  logic                           refine_issue_valid_i,
    input  logic                           refine_issue_high_i,
    input  net_row_t                       refine_issue_data_i,
    output logic                           refine_issue_ready_o,
    input  perm_t                          refine_perm_i,
    input  logic                           refine_perm_valid_i,
    // sorted order to the writer
    output perm_t                          perm_o,
    output logic                           perm_valid_o,
    input  logic                           perm_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  logic start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_i <= 1'b0;
    else start_i <= start_next_i;
  end

  logic flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_i <= 1'b0;
    else flush_i <= flush_next_i;
  end

  localparam int unsigned HalfWays = NetWays / 2;
  localparam int unsigned CreditWidth = $clog2(PermDepth + 1);

  // ===========================================================================
  // Pass issue
  // ===========================================================================

  net_row_t                   low_hold_q;
  entry_t   [   HalfWays-1:0] high_odd_hold_q;
  net_row_t                   even_hold_q;
  logic                       odd_issue_q;
  logic                       odd_again_q;
  logic                       even_issue;
  logic     [CreditWidth-1:0] credits_q;
  logic                       pair_open_q;
  logic                       stage_ready;

  // The second pass of a group rides on the credit taken by its first pass.
  // Long keys issue both halves of a group back to back, because the passes
  // of the tie-break rounds share the low hold and may not fall between them.
  assign stage_ready = stage_valid_i && (stage_high_i ||
      ((credits_q != '0) && (!long_i || stage_pair_i)));

  assign even_issue = net_valid_i && (net_tag_i.pass == PassHigh);
  assign refine_issue_ready_o = !even_issue && !odd_issue_q && !pair_open_q;

  // Re-entry of the even and odd ranks cannot wait, because the network
  // has no stall and only one hold register each
  always_comb begin
    net_valid_o   = 1'b1;
    net_tag_o     = '{again: 1'b0, pass: PassLow};
    net_data_o    = stage_row_i;
    stage_issue_o = 1'b0;
    if (even_issue) begin
      net_tag_o = '{again: net_tag_i.again, pass: PassEven};
      for (int i = 0; i < HalfWays; i++) begin
        net_data_o[i]          = low_hold_q[2*i];
        net_data_o[HalfWays+i] = net_data_i[2*i];
      end
    end else if (odd_issue_q) begin
      net_tag_o = '{again: odd_again_q, pass: PassOdd};
      for (int i = 0; i < HalfWays; i++) begin
        net_data_o[i]          = low_hold_q[2*i+1];
        net_data_o[HalfWays+i] = high_odd_hold_q[i];
      end
    end else if (refine_issue_valid_i && !pair_open_q) begin
      net_tag_o  = '{again: 1'b1, pass: refine_issue_high_i ? PassHigh : PassLow};
      net_data_o = refine_issue_data_i;
    end else if (stage_ready && !flush_i) begin
      stage_issue_o = 1'b1;
      net_tag_o     = '{again: 1'b0, pass: stage_high_i ? PassHigh : PassLow};
    end else begin
      net_valid_o = 1'b0;
    end
  end

  logic perm_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q   <= CreditWidth'(PermDepth);
      pair_open_q <= 1'b0;
      odd_issue_q <= 1'b0;
      odd_again_q <= 1'b0;
    end else if (flush_i || start_i) begin
      credits_q   <= CreditWidth'(PermDepth);
      pair_open_q <= 1'b0;
      odd_issue_q <= 1'b0;
      odd_again_q <= 1'b0;
    end else begin
      odd_issue_q <= even_issue;
      if (even_issue) odd_again_q <= net_tag_i.again;
      credits_q <= credits_q - CreditWidth'(stage_issue_o && !stage_high_i) +
          CreditWidth'(perm_ready_i && perm_valid_o);
      if (stage_issue_o) pair_open_q <= long_i && !stage_high_i;
    end
  end

  // ===========================================================================
  // First store rows of the groups in the network
  // ===========================================================================

  logic                     row_in_ready;
  logic [  CreditWidth-1:0] row_count;
  logic                     row_valid;
  logic                     row_pop;
  logic [StoreRowWidth-1:0] row_head;

  // Groups leave the merge layer in issue order, so a queue of their first
  // rows gives the rounds the rows of the group in hand
  opw_fifo #(
      .T    (logic [StoreRowWidth-1:0]),
      .Depth(PermDepth)
  ) u_row_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || start_i),
      .in_data_i  (stage_first_row_i),
      .in_valid_i (stage_issue_o && !stage_high_i && long_i),
      .in_ready_o (row_in_ready),
      .out_data_o (row_head),
      .out_valid_o(row_valid),
      .out_ready_i(row_pop),
      .count_o    (row_count)
  );

  assign sort_first_row_o = row_head;

  // ===========================================================================
  // Holds and merge layer
  // ===========================================================================

  // Odd-even merge of the two sorted halves: the even and odd ranks are
  // sorted by the network, then one compare-exchange layer finishes
  group_row_t merged;
  logic       merge_fire;
  perm_t      result_q;
  logic       result_valid_q;

  always_comb begin
    merged[0]              = even_hold_q[0];
    merged[GroupRecords-1] = net_data_i[NetWays-1];
    for (int i = 1; i < NetWays; i++) begin
      if (even_hold_q[i] > net_data_i[i-1]) begin
        merged[2*i-1] = net_data_i[i-1];
        merged[2*i]   = even_hold_q[i];
      end else begin
        merged[2*i-1] = even_hold_q[i];
        merged[2*i]   = net_data_i[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (net_valid_i) begin
      case (net_tag_i.pass)
        PassLow:  low_hold_q <= net_data_i;
        PassHigh: begin
          for (int i = 0; i < HalfWays; i++) high_odd_hold_q[i] <= net_data_i[2*i+1];
        end
        PassEven: even_hold_q <= net_data_i;
        default: begin
          for (int i = 0; i < GroupRecords; i++) result_q[i] <= merged[i].pos;
        end
      endcase
    end
  end

  // Short keys need only the order of the merged group, while the tie-break
  // rounds take the whole group straight from the merge layer
  assign merge_fire = net_valid_i && (net_tag_i.pass == PassOdd) && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= merge_fire && !long_i;
    end
  end

  assign merged_o       = merged;
  assign merged_long_o  = merge_fire && long_i && !net_tag_i.again;
  assign merged_again_o = merge_fire && net_tag_i.again;
  assign row_pop        = merged_long_o;

  // ===========================================================================
  // Order queue
  // ===========================================================================

  perm_t                           perm_in;
  logic                            perm_in_ready;
  logic  [$clog2(PermDepth+1)-1:0] perm_count;

  assign perm_in   = long_i ? refine_perm_i : result_q;
  assign perm_push = long_i ? refine_perm_valid_i : result_valid_q;

  opw_fifo #(
      .T    (perm_t),
      .Depth(PermDepth)
  ) u_perm_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || start_i),
      .in_data_i  (perm_in),
      .in_valid_i (perm_push),
      .in_ready_o (perm_in_ready),
      .out_data_o (perm_o),
      .out_valid_o(perm_valid_o),
      .out_ready_i(perm_ready_i),
      .count_o    (perm_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  perm_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) perm_push |-> perm_in_ready);

  row_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_issue_o && !stage_high_i && long_i |-> row_in_ready);

  // A group in the network holds its credit and has no order yet
  rows_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(row_count) + 32'(credits_q) + 32'(perm_count) <= PermDepth);

  row_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merged_long_o |-> row_valid);

  // A stage pass never splits the low and high passes of a round
  pair_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_open_q && net_valid_o && net_tag_o.again |->
      net_tag_o.pass == PassEven || net_tag_o.pass == PassOdd);

  // Every sorted group holds its credit until the writer takes its order
  credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(credits_q) + 32'(perm_count) <= PermDepth);
`endif

endmodule
