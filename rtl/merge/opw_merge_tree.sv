// =============================================================================
// opw_merge_tree.sv : Thirty-two leaf tree of subtrees and top nodes
// =============================================================================

module opw_merge_tree
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                     clk_i,
    input  logic                     rst_sync_ni,
    input  logic                     flush_next_i,
    input  logic                     long_keys_i,
    input  burst_t   [   Leaves-1:0] leaf_i,
    input  logic     [   Leaves-1:0] leaf_valid_i,
    output logic     [   Leaves-1:0] leaf_ready_o,
    output elem_t    [RootWidth-1:0] root_o,
    output logic     [RootWidth-1:0] root_mask_o,
    output logic                     root_end_o,
    output logic                     root_valid_o,
    input  logic                     root_ready_i,
    // one full-key compare at a time for the whole tree
    output tie_req_t                 tie_req_o,
    output logic                     tie_req_valid_o,
    input  logic                     tie_req_ready_i,
    output leaf_t                    tie_node_o,
    input  logic                     tie_done_i,
    input  leaf_t                    tie_done_node_i,
    input  logic                     tie_a_first_i,
    input  code_t                    tie_code_i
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

  localparam int unsigned TopNodes = Subtrees - 1;
  localparam int unsigned TieSources = Subtrees + TopNodes;
  localparam int unsigned TieWidth = $clog2(TieSources);

  // Nodes 1 to 7 emit up to four codes a round from both sides. Below them
  // every node sends up to four codes of one leaf a round, so a leaf that
  // wins many rounds in a row feeds the root at four codes a cycle.
  elem_t    [    TopNodes:1][RootWidth-1:0] link;
  logic     [    TopNodes:1][RootWidth-1:0] link_mask;
  logic     [    TopNodes:1]                link_end;
  logic     [    TopNodes:1]                link_valid;
  logic     [    TopNodes:1]                link_ready;

  burst_t   [  Subtrees-1:0]                sub_out;
  logic     [  Subtrees-1:0]                sub_valid;
  logic     [  Subtrees-1:0]                sub_ready;
  elem_t    [  Subtrees-1:0][RootWidth-1:0] sub_elem;

  tie_req_t [TieSources-1:0]                tie_req;
  leaf_t    [TieSources-1:0]                tie_node;
  logic     [TieSources-1:0]                tie_req_valid;
  logic     [TieSources-1:0]                tie_req_ready;
  logic     [  TieWidth-1:0]                tie_index;

  // ===========================================================================
  // Subtrees
  // ===========================================================================

  for (genvar s = 0; s < Subtrees; s++) begin : g_sub
    opw_merge_subtree #(
        .Cfg (Cfg),
        .Root(Subtrees + s)
    ) u_subtree (
        .clk_i          (clk_i),
        .rst_sync_ni    (rst_sync_ni),
        .flush_next_i   (flush_next_i),
        .long_keys_i    (long_keys_i),
        .leaf_i         (leaf_i[s*SubtreeLeaves+:SubtreeLeaves]),
        .leaf_valid_i   (leaf_valid_i[s*SubtreeLeaves+:SubtreeLeaves]),
        .leaf_ready_o   (leaf_ready_o[s*SubtreeLeaves+:SubtreeLeaves]),
        .out_o          (sub_out[s]),
        .out_valid_o    (sub_valid[s]),
        .out_ready_i    (sub_ready[s]),
        .tie_req_o      (tie_req[s]),
        .tie_node_o     (tie_node[s]),
        .tie_req_valid_o(tie_req_valid[s]),
        .tie_req_ready_i(tie_req_ready[s]),
        .tie_done_i     (tie_done_i),
        .tie_done_node_i(tie_done_node_i),
        .tie_a_first_i  (tie_a_first_i),
        .tie_code_i     (tie_code_i)
    );

    always_comb begin
      for (int k = 0; k < int'(RootWidth); k++) sub_elem[s][k] = burst_elem(sub_out[s], k);
    end
  end

  // ===========================================================================
  // Top nodes
  // ===========================================================================

  for (genvar i = 1; i <= TopNodes; i++) begin : g_node
    elem_t [RootWidth-1:0] a_elem;
    logic  [RootWidth-1:0] a_mask;
    logic                  a_end;
    logic                  a_valid;
    logic                  a_ready;
    elem_t [RootWidth-1:0] b_elem;
    logic  [RootWidth-1:0] b_mask;
    logic                  b_end;
    logic                  b_valid;
    logic                  b_ready;
    logic                  tie_done;

    assign tie_done = tie_done_i && (tie_done_node_i == leaf_t'(i - 1));

    if (2 * i < Subtrees) begin : g_from_nodes
      assign a_elem            = link[2*i];
      assign a_mask            = link_mask[2*i];
      assign a_end             = link_end[2*i];
      assign a_valid           = link_valid[2*i];
      assign b_elem            = link[2*i+1];
      assign b_mask            = link_mask[2*i+1];
      assign b_end             = link_end[2*i+1];
      assign b_valid           = link_valid[2*i+1];
      assign link_ready[2*i]   = a_ready;
      assign link_ready[2*i+1] = b_ready;
    end else begin : g_from_subtrees
      localparam int unsigned Left = 2 * i - Subtrees;
      assign a_elem            = sub_elem[Left];
      assign a_mask            = sub_out[Left].mask;
      assign a_end             = sub_out[Left].end_mark;
      assign a_valid           = sub_valid[Left];
      assign b_elem            = sub_elem[Left+1];
      assign b_mask            = sub_out[Left+1].mask;
      assign b_end             = sub_out[Left+1].end_mark;
      assign b_valid           = sub_valid[Left+1];
      assign sub_ready[Left]   = a_ready;
      assign sub_ready[Left+1] = b_ready;
    end

    opw_merge_wide #(
        .Cfg    (Cfg),
        .InWidth(RootWidth),
        .Width  (RootWidth)
    ) u_node (
        .clk_i          (clk_i),
        .rst_sync_ni    (rst_sync_ni),
        .flush_next_i   (flush_next_i),
        .narrow_i       (long_keys_i),
        .a_i            (a_elem),
        .a_mask_i       (a_mask),
        .a_end_i        (a_end),
        .a_valid_i      (a_valid),
        .a_ready_o      (a_ready),
        .b_i            (b_elem),
        .b_mask_i       (b_mask),
        .b_end_i        (b_end),
        .b_valid_i      (b_valid),
        .b_ready_o      (b_ready),
        .out_o          (link[i]),
        .out_mask_o     (link_mask[i]),
        .out_end_o      (link_end[i]),
        .out_valid_o    (link_valid[i]),
        .out_ready_i    (link_ready[i]),
        .tie_req_o      (tie_req[Subtrees+i-1]),
        .tie_req_valid_o(tie_req_valid[Subtrees+i-1]),
        .tie_req_ready_i(tie_req_ready[Subtrees+i-1]),
        .tie_done_i     (tie_done),
        .tie_a_first_i  (tie_a_first_i),
        .tie_code_i     (tie_code_i)
    );

    assign tie_node[Subtrees+i-1] = leaf_t'(i - 1);
  end

  assign root_o        = link[1];
  assign root_mask_o   = link_mask[1];
  assign root_end_o    = link_end[1];
  assign root_valid_o  = link_valid[1];
  assign link_ready[1] = root_ready_i;

  // ===========================================================================
  // Tie arbitration
  // ===========================================================================

  logic [                TieSources-1:0][$bits(tie_req_t)+LeafWidth-1:0] tie_tagged;
  logic [$bits(tie_req_t)+LeafWidth-1:0]                                 tie_pick;

  for (genvar t = 0; t < TieSources; t++) begin : g_tie
    assign tie_tagged[t] = {tie_node[t], tie_req[t]};
  end

  opw_rr_arb #(
      .T(logic [$bits(tie_req_t)+LeafWidth-1:0]),
      .N(TieSources)
  ) u_tie_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i (tie_tagged),
      .req_valid_i(tie_req_valid),
      .req_ready_o(tie_req_ready),
      .out_data_o (tie_pick),
      .out_valid_o(tie_req_valid_o),
      .out_ready_i(tie_req_ready_i),
      .out_index_o(tie_index)
  );

  // The node travels with the request
  logic unused_index;
  assign unused_index = ^tie_index;

  assign {tie_node_o, tie_req_o} = tie_pick;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  root_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      root_valid_o && !root_ready_i |=> root_valid_o && $stable(
      root_o
  ) && $stable(
      root_mask_o
  ) && $stable(
      root_end_o
  ));

  tie_done_known_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tie_done_i |-> 32'(tie_done_node_i) < Leaves - 1);

  tie_only_long :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tie_req_valid_o |-> long_keys_i);
`endif

endmodule
