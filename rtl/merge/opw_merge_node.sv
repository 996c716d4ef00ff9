// =============================================================================
// opw_merge_node.sv : Two-way merge node on key codes
// =============================================================================

module opw_merge_node
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     flush_i,
    input  logic     long_keys_i,
    // left input holds the lower leaves
    input  elem_t    a_i,
    input  logic     a_valid_i,
    output logic     a_ready_o,
    input  elem_t    b_i,
    input  logic     b_valid_i,
    output logic     b_ready_o,
    output elem_t    out_o,
    output logic     out_valid_o,
    input  logic     out_ready_i,
    // full-key compare on equal codes
    output tie_req_t tie_req_o,
    output logic     tie_req_valid_o,
    input  logic     tie_req_ready_i,
    input  logic     tie_done_i,
    input  logic     tie_a_first_i
);

  elem_t a_head;
  elem_t b_head;
  logic  a_head_valid;
  logic  b_head_valid;
  logic  take_a;
  logic  take_b;
  logic  decided;
  logic  need_tie;
  logic  tie_wait_q;
  logic  tie_known_q;
  logic  tie_a_first_q;
  logic  code_less;
  logic  code_equal;
  logic  rank_first;

  // ===========================================================================
  // Input buffers
  // ===========================================================================

  // Occupancy is not needed, the input handshake covers it
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (elem_t),
      .Depth(2)
  ) u_a (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (a_i),
      .in_valid_i (a_valid_i),
      .in_ready_o (a_ready_o),
      .out_data_o (a_head),
      .out_valid_o(a_head_valid),
      .out_ready_i(take_a && out_ready_i),
      .count_o    ()
  );

  opw_fifo #(
      .T    (elem_t),
      .Depth(2)
  ) u_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (b_i),
      .in_valid_i (b_valid_i),
      .in_ready_o (b_ready_o),
      .out_data_o (b_head),
      .out_valid_o(b_head_valid),
      .out_ready_i(take_b && out_ready_i),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Select
  // ===========================================================================

  assign code_less  = a_head.code < b_head.code;
  assign rank_first = rank_of(a_head.leaf) < rank_of(b_head.leaf);
  assign code_equal = a_head.code == b_head.code;

  always_comb begin
    take_a   = 1'b0;
    take_b   = 1'b0;
    need_tie = 1'b0;
    if (a_head_valid && b_head_valid) begin
      if (a_head.end_mark && b_head.end_mark) begin
        take_a = 1'b1;
        take_b = 1'b1;
      end else if (a_head.end_mark) begin
        take_b = 1'b1;
      end else if (b_head.end_mark) begin
        take_a = 1'b1;
      end else if (code_less || (code_equal && !long_keys_i && rank_first)) begin
        take_a = 1'b1;
      end else if (!code_equal || !long_keys_i) begin
        take_b = 1'b1;
      end else if (tie_known_q) begin
        take_a = tie_a_first_q;
        take_b = !tie_a_first_q;
      end else begin
        need_tie = 1'b1;
      end
    end
  end

  assign decided          = take_a || take_b;
  assign out_valid_o      = decided;
  assign out_o            = take_a ? a_head : b_head;

  // ===========================================================================
  // Tie requests
  // ===========================================================================

  assign tie_req_valid_o  = need_tie && !tie_wait_q;
  assign tie_req_o.leaf_a = a_head.leaf;
  assign tie_req_o.lane_a = a_head.lane;
  assign tie_req_o.leaf_b = b_head.leaf;
  assign tie_req_o.lane_b = b_head.lane;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tie_wait_q    <= 1'b0;
      tie_known_q   <= 1'b0;
      tie_a_first_q <= 1'b0;
    end else if (flush_i) begin
      tie_wait_q  <= 1'b0;
      tie_known_q <= 1'b0;
    end else begin
      if (tie_req_valid_o && tie_req_ready_i) tie_wait_q <= 1'b1;
      if (tie_done_i) begin
        tie_wait_q    <= 1'b0;
        tie_known_q   <= 1'b1;
        tie_a_first_q <= tie_a_first_i;
      end
      if (decided && out_ready_i) tie_known_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  tie_only_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tie_done_i |-> tie_wait_q);

  tie_heads_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      tie_wait_q |-> a_head_valid && b_head_valid && need_tie);

  sorted_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_o.end_mark && a_head_valid && !a_head.end_mark &&
      b_head_valid && !b_head.end_mark |-> out_o.code <= (take_a ? b_head.code : a_head.code));
`endif

endmodule
