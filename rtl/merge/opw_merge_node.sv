// =============================================================================
// opw_merge_node.sv : Two-way merge node on bursts of key codes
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
    input  burst_t   a_i,
    input  logic     a_valid_i,
    output logic     a_ready_o,
    input  burst_t   b_i,
    input  logic     b_valid_i,
    output logic     b_ready_o,
    output burst_t   out_o,
    output logic     out_valid_o,
    input  logic     out_ready_i,
    // full-key compare on equal codes
    output tie_req_t tie_req_o,
    output logic     tie_req_valid_o,
    input  logic     tie_req_ready_i,
    input  logic     tie_done_i,
    input  logic     tie_a_first_i,
    input  code_t    tie_code_i
);

  burst_t                 a_head;
  burst_t                 b_head;
  logic                   a_head_valid;
  logic                   b_head_valid;
  logic   [          1:0] a_sent_q;
  logic   [          1:0] b_sent_q;
  burst_t                 a_rest;
  burst_t                 b_rest;
  logic                   a_pop;
  logic                   b_pop;
  logic                   take_a;
  logic                   take_b;
  logic   [RootWidth-1:0] take_mask;
  logic                   decided;
  logic                   need_tie;
  logic                   tie_wait_q;
  logic                   tie_known_q;
  logic                   tie_a_first_q;
  logic                   rank_first;
  code_t                  a_code;
  code_t                  b_code;
  logic                   tie_case;
  code_t                  tie_code_q;
  logic                   override_q;
  logic                   override_b_q;
  code_t                  override_code_q;
  logic   [RootWidth-1:0] a_ahead;
  logic   [RootWidth-1:0] b_ahead;
  logic   [RootWidth-1:0] a_prefix;
  logic   [RootWidth-1:0] b_prefix;

  // ===========================================================================
  // Input buffers
  // ===========================================================================

  // Occupancy is not needed, the input handshake covers it
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (burst_t),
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
      .out_ready_i(a_pop),
      .count_o    ()
  );

  opw_fifo #(
      .T    (burst_t),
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
      .out_ready_i(b_pop),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Elements of a head burst not yet sent
  assign a_rest     = burst_drop(a_head, a_sent_q);
  assign b_rest     = burst_drop(b_head, b_sent_q);

  // ===========================================================================
  // Select
  // ===========================================================================

  // With long keys both heads carry codes against the last output. Only the
  // loser of a full-key compare needs a new one, which replaces its own.
  assign a_code     = (override_q && !override_b_q) ? override_code_q : a_rest.code[0];
  assign b_code     = (override_q && override_b_q) ? override_code_q : b_rest.code[0];
  assign rank_first = rank_of(a_head.leaf) < rank_of(b_head.leaf);

  // Equal nonzero codes need the full keys. Code 0 is a key equal to the last
  // output, so two of them are equal keys.
  assign tie_case   = long_keys_i && (a_code == b_code) && (a_code != '0);

  // Elements of each side that go ahead of the other side's first element.
  // Both sides are sorted, so the leading run of them can leave together.
  always_comb begin
    a_ahead    = '0;
    b_ahead    = '0;
    a_ahead[0] = (a_code < b_code) || ((a_code == b_code) && rank_first);
    b_ahead[0] = (b_code < a_code) || ((a_code == b_code) && !rank_first);
    if (!long_keys_i) begin
      for (int i = 1; i < int'(RootWidth); i++) begin
        a_ahead[i] = a_rest.mask[i] && ((a_rest.code[i] < b_code) ||
                                        ((a_rest.code[i] == b_code) && rank_first));
        b_ahead[i] = b_rest.mask[i] && ((b_rest.code[i] < a_code) ||
                                        ((b_rest.code[i] == a_code) && !rank_first));
      end
    end
  end

  always_comb begin
    logic a_run;
    logic b_run;
    a_run = 1'b1;
    b_run = 1'b1;
    for (int i = 0; i < int'(RootWidth); i++) begin
      a_run       = a_run && a_ahead[i];
      b_run       = b_run && b_ahead[i];
      a_prefix[i] = a_run;
      b_prefix[i] = b_run;
    end
  end

  always_comb begin
    take_a    = 1'b0;
    take_b    = 1'b0;
    take_mask = '0;
    need_tie  = 1'b0;
    if (a_head_valid && b_head_valid) begin
      if (a_head.end_mark && b_head.end_mark) begin
        take_a = 1'b1;
        take_b = 1'b1;
      end else if (a_head.end_mark) begin
        take_b    = 1'b1;
        take_mask = b_rest.mask;
      end else if (b_head.end_mark) begin
        take_a    = 1'b1;
        take_mask = a_rest.mask;
      end else if (!tie_case && a_ahead[0]) begin
        take_a    = 1'b1;
        take_mask = a_prefix;
      end else if (!tie_case) begin
        take_b    = 1'b1;
        take_mask = b_prefix;
      end else if (tie_known_q) begin
        take_a    = tie_a_first_q;
        take_b    = !tie_a_first_q;
        take_mask = RootWidth'(1);
      end else begin
        need_tie = 1'b1;
      end
    end
  end

  assign decided     = take_a || take_b;
  assign out_valid_o = decided;

  always_comb begin
    out_o      = take_a ? a_rest : b_rest;
    out_o.mask = take_mask;
    out_o.last = out_o.last & take_mask;
    if (long_keys_i) out_o.code[0] = take_a ? a_code : b_code;
    if (take_a && take_b) begin
      out_o      = a_head;
      out_o.mask = '0;
      out_o.last = '0;
    end
  end

  // A head leaves once every element has been sent
  assign a_pop = decided && out_ready_i && take_a && (a_head.end_mark || take_mask == a_rest.mask);
  assign b_pop = decided && out_ready_i && take_b && (b_head.end_mark || take_mask == b_rest.mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_sent_q <= '0;
      b_sent_q <= '0;
    end else if (flush_i) begin
      a_sent_q <= '0;
      b_sent_q <= '0;
    end else if (decided && out_ready_i) begin
      if (a_pop) begin
        a_sent_q <= '0;
      end else if (take_a) begin
        a_sent_q <= a_sent_q + 2'($countones(take_mask));
      end
      if (b_pop) begin
        b_sent_q <= '0;
      end else if (take_b) begin
        b_sent_q <= b_sent_q + 2'($countones(take_mask));
      end
    end
  end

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
      tie_wait_q      <= 1'b0;
      tie_known_q     <= 1'b0;
      tie_a_first_q   <= 1'b0;
      tie_code_q      <= '0;
      override_q      <= 1'b0;
      override_b_q    <= 1'b0;
      override_code_q <= '0;
    end else if (flush_i) begin
      tie_wait_q  <= 1'b0;
      tie_known_q <= 1'b0;
      override_q  <= 1'b0;
    end else begin
      if (tie_req_valid_o && tie_req_ready_i) tie_wait_q <= 1'b1;
      if (tie_done_i) begin
        tie_wait_q    <= 1'b0;
        tie_known_q   <= 1'b1;
        tie_a_first_q <= tie_a_first_i;
        tie_code_q    <= tie_code_i;
      end
      if (decided && out_ready_i) begin
        tie_known_q <= 1'b0;
        if (tie_case && a_head_valid && b_head_valid && !a_head.end_mark && !b_head.end_mark) begin
          override_q      <= 1'b1;
          override_b_q    <= take_a;
          override_code_q <= tie_code_q;
        end else if ((take_a && !override_b_q) || (take_b && override_b_q)) begin
          override_q <= 1'b0;
        end
      end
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
      b_head_valid && !b_head.end_mark |-> out_o.code[0] <= (take_a ? b_code : a_code));

  head_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_head_valid && !a_head.end_mark |-> a_rest.mask[0]);

  out_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> ((out_o.mask + 1'b1) & out_o.mask) == '0);

  long_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && long_keys_i |-> out_o.mask[RootWidth-1:1] == '0);
`endif

endmodule
