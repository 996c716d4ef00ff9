// =============================================================================
// opw_merge_subtree.sv : Four-leaf merge subtree, one layout unit
// =============================================================================

module opw_merge_subtree
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t    Cfg  = OpwDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Root = 8  // heap number of the subtree root in the tree
) (
    input  logic                         clk_i,
    input  logic                         rst_sync_ni,
    input  logic                         flush_next_i,
    input  logic                         long_keys_i,
    input  burst_t   [SubtreeLeaves-1:0] leaf_i,
    input  logic     [SubtreeLeaves-1:0] leaf_valid_i,
    output logic     [SubtreeLeaves-1:0] leaf_ready_o,
    output burst_t                       out_o,
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    // full-key compares of the subtree, tagged with the tree node
    output tie_req_t                     tie_req_o,
    output leaf_t                        tie_node_o,
    output logic                         tie_req_valid_o,
    input  logic                         tie_req_ready_i,
    input  logic                         tie_done_i,
    input  leaf_t                        tie_done_node_i,
    input  logic                         tie_a_first_i,
    input  code_t                        tie_code_i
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

  localparam int unsigned Nodes = SubtreeLeaves - 1;
  localparam int unsigned NodeWidth = $clog2(Nodes);

  typedef struct packed {
    tie_req_t req;
    leaf_t    node;
  } tie_entry_t;

  // Local heap numbering: node 1 is the subtree root, positions SubtreeLeaves
  // to 2*SubtreeLeaves-1 are the leaves
  burst_t     [2*SubtreeLeaves-1:1] link;
  logic       [2*SubtreeLeaves-1:1] link_valid;
  logic       [2*SubtreeLeaves-1:1] link_ready;

  tie_entry_t [          Nodes-1:0] tie_req;
  logic       [          Nodes-1:0] tie_req_valid;
  logic       [          Nodes-1:0] tie_req_ready;

  // ===========================================================================
  // Leaves and nodes
  // ===========================================================================

  for (genvar l = 0; l < SubtreeLeaves; l++) begin : g_leaf
    assign link[SubtreeLeaves+l]       = leaf_i[l];
    assign link_valid[SubtreeLeaves+l] = leaf_valid_i[l];
    assign leaf_ready_o[l]             = link_ready[SubtreeLeaves+l];
  end

  for (genvar i = 1; i < SubtreeLeaves; i++) begin : g_node
    localparam int unsigned Level = $clog2(i + 1) - 1;
    localparam int unsigned TreeNode = Root * (1 << Level) + i - (1 << Level);
    logic tie_done;

    assign tie_done          = tie_done_i && (tie_done_node_i == leaf_t'(TreeNode - 1));
    assign tie_req[i-1].node = leaf_t'(TreeNode - 1);

    opw_merge_node #(
        .Cfg(Cfg)
    ) u_node (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .flush_i        (flush_i),
        .long_keys_i    (long_keys_i),
        .a_i            (link[2*i]),
        .a_valid_i      (link_valid[2*i]),
        .a_ready_o      (link_ready[2*i]),
        .b_i            (link[2*i+1]),
        .b_valid_i      (link_valid[2*i+1]),
        .b_ready_o      (link_ready[2*i+1]),
        .out_o          (link[i]),
        .out_valid_o    (link_valid[i]),
        .out_ready_i    (link_ready[i]),
        .tie_req_o      (tie_req[i-1].req),
        .tie_req_valid_o(tie_req_valid[i-1]),
        .tie_req_ready_i(tie_req_ready[i-1]),
        .tie_done_i     (tie_done),
        .tie_a_first_i  (tie_a_first_i),
        .tie_code_i     (tie_code_i)
    );
  end

  // ===========================================================================
  // Registered boundary
  // ===========================================================================

  // Occupancy is not needed, the handshakes cover it
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (burst_t),
      .Depth(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (link[1]),
      .in_valid_i (link_valid[1]),
      .in_ready_o (link_ready[1]),
      .out_data_o (out_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .count_o    ()
  );

  tie_entry_t                 tie_pick;
  logic                       tie_pick_valid;
  logic                       tie_pick_ready;
  tie_entry_t                 tie_out;
  logic       [NodeWidth-1:0] tie_index;

  opw_rr_arb #(
      .T(tie_entry_t),
      .N(Nodes)
  ) u_tie_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i (tie_req),
      .req_valid_i(tie_req_valid),
      .req_ready_o(tie_req_ready),
      .out_data_o (tie_pick),
      .out_valid_o(tie_pick_valid),
      .out_ready_i(tie_pick_ready),
      .out_index_o(tie_index)
  );

  opw_fifo #(
      .T    (tie_entry_t),
      .Depth(2)
  ) u_tie (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (tie_pick),
      .in_valid_i (tie_pick_valid),
      .in_ready_o (tie_pick_ready),
      .out_data_o (tie_out),
      .out_valid_o(tie_req_valid_o),
      .out_ready_i(tie_req_ready_i),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The node travels with the request
  logic unused_index;
  assign unused_index = ^tie_index;

  assign tie_req_o    = tie_out.req;
  assign tie_node_o   = tie_out.node;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));

  tie_only_long :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tie_req_valid_o |-> long_keys_i);
`endif

endmodule
