// =============================================================================
// opw_merge_tree.sv : Thirty-two leaf tree of merge nodes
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
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic                     long_keys_i,
    input  elem_t    [   Leaves-1:0] leaf_i,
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

  localparam int unsigned Nodes = Leaves - 1;
  localparam int unsigned NodeWidth = $clog2(Leaves);

  // Heap numbering: node 1 is the root, node i has children 2i and 2i+1, and
  // positions Leaves to 2*Leaves-1 are the leaves. Nodes 1 to 3 emit four
  // codes a round, nodes 4 to 7 two and the rest one, which leaves every level
  // twice the rate that random keys need on average.
  elem_t    [ 2*Leaves-1:1][RootWidth-1:0] link;
  logic     [ 2*Leaves-1:1][RootWidth-1:0] link_mask;
  logic     [ 2*Leaves-1:1]                link_end;
  logic     [ 2*Leaves-1:1]                link_valid;
  logic     [ 2*Leaves-1:1]                link_ready;

  tie_req_t [    Nodes-1:0]                tie_req;
  logic     [    Nodes-1:0]                tie_req_valid;
  logic     [    Nodes-1:0]                tie_req_ready;
  logic     [NodeWidth-1:0]                tie_index;

  // ===========================================================================
  // Leaves and nodes
  // ===========================================================================

  for (genvar l = 0; l < Leaves; l++) begin : g_leaf
    always_comb begin
      link[Leaves+l]      = '0;
      link[Leaves+l][0]   = leaf_i[l];
      link_mask[Leaves+l] = RootWidth'(!leaf_i[l].end_mark);
    end
    assign link_end[Leaves+l]   = leaf_i[l].end_mark;
    assign link_valid[Leaves+l] = leaf_valid_i[l];
    assign leaf_ready_o[l]      = link_ready[Leaves+l];
  end

  for (genvar i = 1; i < Leaves; i++) begin : g_node
    localparam int unsigned Width = (i < 4) ? 4 : ((i < 8) ? 2 : 1);
    localparam int unsigned InWidth = (i < 2) ? 4 : ((i < 4) ? 2 : 1);
    logic tie_done;

    assign tie_done = tie_done_i && (tie_done_node_i == leaf_t'(i - 1));

    if (Width == 1) begin : g_single
      elem_t a;
      elem_t b;
      elem_t out;

      always_comb begin
        a          = link[2*i][0];
        a.end_mark = link_end[2*i];
        b          = link[2*i+1][0];
        b.end_mark = link_end[2*i+1];
      end

      opw_merge_node #(
          .Cfg(Cfg)
      ) u_node (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .flush_i        (flush_i),
          .long_keys_i    (long_keys_i),
          .a_i            (a),
          .a_valid_i      (link_valid[2*i]),
          .a_ready_o      (link_ready[2*i]),
          .b_i            (b),
          .b_valid_i      (link_valid[2*i+1]),
          .b_ready_o      (link_ready[2*i+1]),
          .out_o          (out),
          .out_valid_o    (link_valid[i]),
          .out_ready_i    (link_ready[i]),
          .tie_req_o      (tie_req[i-1]),
          .tie_req_valid_o(tie_req_valid[i-1]),
          .tie_req_ready_i(tie_req_ready[i-1]),
          .tie_done_i     (tie_done),
          .tie_a_first_i  (tie_a_first_i),
          .tie_code_i     (tie_code_i)
      );

      always_comb begin
        link[i]      = '0;
        link[i][0]   = out;
        link_mask[i] = RootWidth'(!out.end_mark);
      end
      assign link_end[i] = out.end_mark;
    end else begin : g_wide
      elem_t [Width-1:0] out;
      logic  [Width-1:0] out_mask;

      opw_merge_wide #(
          .Cfg    (Cfg),
          .InWidth(InWidth),
          .Width  (Width)
      ) u_node (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .flush_i        (flush_i),
          .narrow_i       (long_keys_i),
          .a_i            (link[2*i][InWidth-1:0]),
          .a_mask_i       (link_mask[2*i][InWidth-1:0]),
          .a_end_i        (link_end[2*i]),
          .a_valid_i      (link_valid[2*i]),
          .a_ready_o      (link_ready[2*i]),
          .b_i            (link[2*i+1][InWidth-1:0]),
          .b_mask_i       (link_mask[2*i+1][InWidth-1:0]),
          .b_end_i        (link_end[2*i+1]),
          .b_valid_i      (link_valid[2*i+1]),
          .b_ready_o      (link_ready[2*i+1]),
          .out_o          (out),
          .out_mask_o     (out_mask),
          .out_end_o      (link_end[i]),
          .out_valid_o    (link_valid[i]),
          .out_ready_i    (link_ready[i]),
          .tie_req_o      (tie_req[i-1]),
          .tie_req_valid_o(tie_req_valid[i-1]),
          .tie_req_ready_i(tie_req_ready[i-1]),
          .tie_done_i     (tie_done),
          .tie_a_first_i  (tie_a_first_i),
          .tie_code_i     (tie_code_i)
      );

      always_comb begin
        link[i]                 = '0;
        link[i][Width-1:0]      = out;
        link_mask[i]            = '0;
        link_mask[i][Width-1:0] = out_mask;
      end
    end
  end

  // Links below the wide nodes carry fewer codes than the root
  logic unused_mask;
  assign unused_mask   = ^link_mask;

  assign root_o        = link[1];
  assign root_mask_o   = link_mask[1];
  assign root_end_o    = link_end[1];
  assign root_valid_o  = link_valid[1];
  assign link_ready[1] = root_ready_i;

  // ===========================================================================
  // Tie arbitration
  // ===========================================================================

  opw_rr_arb #(
      .T(tie_req_t),
      .N(Nodes)
  ) u_tie_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i (tie_req),
      .req_valid_i(tie_req_valid),
      .req_ready_o(tie_req_ready),
      .out_data_o (tie_req_o),
      .out_valid_o(tie_req_valid_o),
      .out_ready_i(tie_req_ready_i),
      .out_index_o(tie_index)
  );

  assign tie_node_o = leaf_t'(tie_index);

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) tie_done_i |-> 32'(tie_done_node_i) < Nodes);

  tie_only_long :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tie_req_valid_o |-> long_keys_i);
`endif

endmodule
