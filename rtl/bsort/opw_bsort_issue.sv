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
    input  net_row_t                       stage_row_i,
    input  logic       [StoreRowWidth-1:0] stage_first_row_i,
    output logic                           stage_issue_o,
    // sorting network
    output logic                           net_valid_o,
    output pass_e                          net_tag_o,
    output net_row_t                       net_data_o,
    input  logic                           net_valid_i,
    input  pass_e                          net_tag_i,
    input  net_row_t                       net_data_i,
    // tie-break rounds
    output group_row_t                     merged_o,
    output logic                           merged_long_o,
    output logic       [StoreRowWidth-1:0] sort_first_row_o,
    input  logic                           refine_busy_i,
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
  logic                       even_issue;
  logic     [CreditWidth-1:0] credits_q;
  logic                       sorting_q;
  logic                       stage_ready;

  // The second pass of a group rides on the credit taken by its first pass
  assign stage_ready = stage_valid_i && (stage_high_i ||
      ((credits_q != '0) && !(long_i && sorting_q)));

  assign even_issue = net_valid_i && (net_tag_i == PassHigh);
  assign refine_issue_ready_o = !even_issue && !odd_issue_q;

  // Re-entry of the even and odd ranks cannot wait, because the network
  // has no stall and only one hold register each
  always_comb begin
    net_valid_o   = 1'b1;
    net_tag_o     = PassLow;
    net_data_o    = stage_row_i;
    stage_issue_o = 1'b0;
    if (even_issue) begin
      net_tag_o = PassEven;
      for (int i = 0; i < HalfWays; i++) begin
        net_data_o[i]          = low_hold_q[2*i];
        net_data_o[HalfWays+i] = net_data_i[2*i];
      end
    end else if (odd_issue_q) begin
      net_tag_o = PassOdd;
      for (int i = 0; i < HalfWays; i++) begin
        net_data_o[i]          = low_hold_q[2*i+1];
        net_data_o[HalfWays+i] = high_odd_hold_q[i];
      end
    end else if (refine_issue_valid_i) begin
      net_tag_o  = refine_issue_high_i ? PassHigh : PassLow;
      net_data_o = refine_issue_data_i;
    end else if (stage_ready && !flush_i) begin
      stage_issue_o = 1'b1;
      net_tag_o     = stage_high_i ? PassHigh : PassLow;
    end else begin
      net_valid_o = 1'b0;
    end
  end

  logic perm_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q   <= CreditWidth'(PermDepth);
      sorting_q   <= 1'b0;
      odd_issue_q <= 1'b0;
    end else if (flush_i || start_i) begin
      credits_q   <= CreditWidth'(PermDepth);
      sorting_q   <= 1'b0;
      odd_issue_q <= 1'b0;
    end else begin
      odd_issue_q <= even_issue;
      credits_q <= credits_q - CreditWidth'(stage_issue_o && !stage_high_i) +
          CreditWidth'(perm_ready_i && perm_valid_o);
      if (stage_issue_o && !stage_high_i && long_i) sorting_q <= 1'b1;
      else if (refine_perm_valid_i) sorting_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sort_first_row_o <= '0;
    end else if (stage_issue_o && !stage_high_i) begin
      sort_first_row_o <= stage_first_row_i;
    end
  end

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
      case (net_tag_i)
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
  assign merge_fire = net_valid_i && (net_tag_i == PassOdd) && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= merge_fire && !long_i;
    end
  end

  assign merged_o      = merged;
  assign merged_long_o = merge_fire && long_i;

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

  refine_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merged_long_o |-> !refine_busy_i);

  // Every sorted group holds its credit until the writer takes its order
  credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(credits_q) + 32'(perm_count) <= PermDepth);
`endif

endmodule
