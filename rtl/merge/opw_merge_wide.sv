// =============================================================================
// opw_merge_wide.sv : Merge node emitting several codes a cycle
// =============================================================================

module opw_merge_wide
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t    Cfg     = OpwDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned InWidth = 4,
    parameter int unsigned Width   = 4
) (
    input  logic                   clk_i,
    input  logic                   rst_sync_ni,
    input  logic                   flush_next_i,
    input  logic                   narrow_i,
    input  elem_t    [InWidth-1:0] a_i,
    input  logic     [InWidth-1:0] a_mask_i,
    input  logic                   a_end_i,
    input  logic                   a_valid_i,
    output logic                   a_ready_o,
    input  elem_t    [InWidth-1:0] b_i,
    input  logic     [InWidth-1:0] b_mask_i,
    input  logic                   b_end_i,
    input  logic                   b_valid_i,
    output logic                   b_ready_o,
    output elem_t    [  Width-1:0] out_o,
    output logic     [  Width-1:0] out_mask_o,
    output logic                   out_end_o,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output tie_req_t               tie_req_o,
    output logic                   tie_req_valid_o,
    input  logic                   tie_req_ready_i,
    input  logic                   tie_done_i,
    input  logic                   tie_a_first_i,
    input  code_t                  tie_code_i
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

  localparam int unsigned BankDepth = 3;
  localparam int unsigned Stages = $clog2(Width);
  localparam int unsigned OutDepth = Stages + 4;  // rounds in the sort pipeline and two spare
  localparam int unsigned BankWidth = (Width > 1) ? $clog2(Width) : 1;

  typedef struct packed {
    logic [Width-1:0]  mask;
    logic              end_mark;
    elem_t [Width-1:0] elem;
  } block_t;

  // ===========================================================================
  // Input banks
  // ===========================================================================

  elem_t [1:0][Width-1:0] head;
  logic  [1:0][Width-1:0] head_valid;
  logic  [1:0][Width-1:0] bank_ready;
  logic  [1:0][Width-1:0] pop;

  for (genvar s = 0; s < 2; s++) begin : g_side
    elem_t [  InWidth-1:0] in_elem;
    logic  [  InWidth-1:0] in_mask;
    logic                  in_end;
    logic                  in_valid;
    logic                  in_ready;
    logic                  take;
    logic  [BankWidth-1:0] write_bank_q;
    logic  [    Width-1:0] push;
    elem_t [    Width-1:0] push_elem;

    assign in_elem  = (s == 0) ? a_i : b_i;
    assign in_mask  = (s == 0) ? a_mask_i : b_mask_i;
    assign in_end   = (s == 0) ? a_end_i : b_end_i;
    assign in_valid = (s == 0) ? a_valid_i : b_valid_i;
    assign in_ready = narrow_i ? bank_ready[s][0] : (bank_ready[s] == '1);
    assign take     = in_valid && in_ready;

    // An end marker goes into every bank, so that the next set starts in bank 0
    always_comb begin
      push      = '0;
      push_elem = '0;
      if (take) begin
        if (in_end) begin
          for (int k = 0; k < int'(Width); k++) begin
            push[k]               = !narrow_i || k == 0;
            push_elem[k].end_mark = 1'b1;
          end
        end else if (narrow_i) begin
          push[0]      = in_mask[0];
          push_elem[0] = in_elem[0];
        end else begin
          for (int j = 0; j < int'(InWidth); j++) begin
            if (in_mask[j]) begin
              push[write_bank_q+BankWidth'(j)]      = 1'b1;
              push_elem[write_bank_q+BankWidth'(j)] = in_elem[j];
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_bank_q <= '0;
      end else if (flush_i) begin
        write_bank_q <= '0;
      end else if (take) begin
        if (in_end || narrow_i) begin
          write_bank_q <= '0;
        end else begin
          write_bank_q <= write_bank_q + BankWidth'($countones(in_mask));
        end
      end
    end

    // Bank occupancy is not needed, the side's ready covers it
    for (genvar k = 0; k < Width; k++) begin : g_bank
      /* verilator lint_off PINCONNECTEMPTY */
      opw_fifo #(
          .T    (elem_t),
          .Depth(BankDepth)
      ) u_bank (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (flush_i),
          .in_data_i  (push_elem[k]),
          .in_valid_i (push[k]),
          .in_ready_o (bank_ready[s][k]),
          .out_data_o (head[s][k]),
          .out_valid_o(head_valid[s][k]),
          .out_ready_i(pop[s][k]),
          .count_o    ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end

    if (s == 0) begin : g_ready_a
      assign a_ready_o = in_ready;
    end else begin : g_ready_b
      assign b_ready_o = in_ready;
    end
  end

  // ===========================================================================
  // Selectors
  // ===========================================================================

  // Selector i merges bank i of the left side with bank Width-1-i of the right
  // side. The codes it picks in one round are the smallest Width of both sides
  // and form a bitonic sequence, sorted below. Long keys run one code a round
  // through bank 0 and send equal codes to the full-key compare.

  logic   [$clog2(OutDepth+1)-1:0] out_count;
  logic   [              Stages:0] stage_valid_q;
  logic                            room;
  logic                            all_valid;
  logic                            all_end;
  logic                            fire;
  logic   [             Width-1:0] take_a;
  logic   [             Width-1:0] take_b;
  block_t                          round;
  logic                            need_tie;
  logic                            tie_wait_q;
  logic                            tie_known_q;
  logic                            tie_a_first_q;
  code_t                           tie_code_q;
  code_t  [                   1:0] narrow_code;
  logic                            tie_case;
  logic                            override_q;
  logic                            override_b_q;
  code_t                           override_code_q;

  // Narrow rounds carry codes against the last output. Only the loser of a
  // full-key compare needs a new one, which replaces its own.
  assign narrow_code[0] = (override_q && !override_b_q) ? override_code_q : head[0][0].code;
  assign narrow_code[1] = (override_q && override_b_q) ? override_code_q : head[1][0].code;

  // Code 0 is a key equal to the last output, so two of them are equal keys
  assign tie_case = narrow_i && (narrow_code[0] == narrow_code[1]) && (narrow_code[0] != '0) &&
      !head[0][0].end_mark && !head[1][0].end_mark;

  assign room = 32'(out_count) + 32'($countones(stage_valid_q)) < OutDepth;

  always_comb begin
    all_valid = narrow_i ? (head_valid[0][0] && head_valid[1][0]) :
        ((head_valid[0] == '1) && (head_valid[1] == '1));
    all_end = 1'b1;
    for (int k = 0; k < int'(Width); k++) begin
      if (!narrow_i || k == 0) begin
        all_end = all_end && head[0][k].end_mark && head[1][k].end_mark;
      end
    end
  end

  always_comb begin
    take_a   = '0;
    take_b   = '0;
    need_tie = 1'b0;
    for (int i = 0; i < int'(Width); i++) begin
      code_t a_code;
      code_t b_code;
      logic  a_end;
      logic  b_end;
      leaf_t a_rank;
      leaf_t b_rank;
      a_code = narrow_i ? narrow_code[0] : head[0][i].code;
      a_end  = head[0][i].end_mark;
      b_code = narrow_i ? narrow_code[1] : head[1][Width-1-i].code;
      b_end  = narrow_i ? head[1][0].end_mark : head[1][Width-1-i].end_mark;
      a_rank = rank_of(head[0][i].leaf);
      b_rank = rank_of(narrow_i ? head[1][0].leaf : head[1][Width-1-i].leaf);
      if (!narrow_i || i == 0) begin
        if (a_end && b_end) begin
          take_a[i] = 1'b0;
        end else if (b_end) begin
          take_a[i] = 1'b1;
        end else if (a_end) begin
          take_b[i] = 1'b1;
        end else if (a_code < b_code || (a_code == b_code && !tie_case && a_rank < b_rank)) begin
          take_a[i] = 1'b1;
        end else if (!tie_case) begin
          take_b[i] = 1'b1;
        end else if (tie_known_q) begin
          take_a[i] = tie_a_first_q;
          take_b[i] = !tie_a_first_q;
        end else begin
          need_tie = 1'b1;
        end
      end
    end
  end

  assign fire = all_valid && room && !need_tie && !flush_i;

  always_comb begin
    pop = '0;
    if (fire) begin
      for (int i = 0; i < int'(Width); i++) begin
        if (all_end) begin
          if (!narrow_i || i == 0) begin
            pop[0][i] = 1'b1;
            pop[1][i] = 1'b1;
          end
        end else begin
          if (take_a[i]) pop[0][i] = 1'b1;
          if (take_b[i]) pop[1][narrow_i?0 : Width-1-i] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    round          = '0;
    round.end_mark = all_end;
    if (!all_end) begin
      for (int i = 0; i < int'(Width); i++) begin
        round.mask[i] = take_a[i] || take_b[i];
        round.elem[i] = take_a[i] ? head[0][i] : (narrow_i ? head[1][0] : head[1][Width-1-i]);
      end
      if (narrow_i) round.elem[0].code = take_a[0] ? narrow_code[0] : narrow_code[1];
    end
  end

  // ===========================================================================
  // Full-key compare in narrow rounds
  // ===========================================================================

  assign tie_req_valid_o  = need_tie && all_valid && !tie_wait_q;
  assign tie_req_o.leaf_a = head[0][0].leaf;
  assign tie_req_o.lane_a = head[0][0].lane;
  assign tie_req_o.leaf_b = head[1][0].leaf;
  assign tie_req_o.lane_b = head[1][0].lane;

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
      if (fire) begin
        tie_known_q <= 1'b0;
        if (tie_case) begin
          override_q      <= 1'b1;
          override_b_q    <= take_a[0];
          override_code_q <= tie_code_q;
        end else if (pop[0][0] && !override_b_q || pop[1][0] && override_b_q) begin
          override_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Bitonic sort of a round
  // ===========================================================================

  // Same-leaf codes keep storage order, found from the lane distance in the ring.
  // Only the code, leaf and lane fields order a round.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic after(elem_t x, logic x_valid, elem_t y, logic y_valid);
    store_lane_t distance;
    if (!x_valid) return y_valid;
    if (!y_valid) return 1'b0;
    if (x.code != y.code) return x.code > y.code;
    if (x.leaf != y.leaf) return rank_of(x.leaf) > rank_of(y.leaf);
    distance = x.lane - y.lane;
    return !distance[StoreLaneWidth-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  block_t [Stages:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else if (flush_i) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-1:0], fire};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[0] <= round;
    for (int st = 0; st < int'(Stages); st++) begin
      int unsigned span;
      block_t      next;
      span = Width >> (st + 1);
      next = stage_q[st];
      for (int i = 0; i < int'(Width); i++) begin
        if ((i / span) % 2 == 0) begin
          if (after(
                  stage_q[st].elem[i],
                  stage_q[st].mask[i],
                  stage_q[st].elem[i+span],
                  stage_q[st].mask[i+span]
              )) begin
            next.elem[i]      = stage_q[st].elem[i+span];
            next.mask[i]      = stage_q[st].mask[i+span];
            next.elem[i+span] = stage_q[st].elem[i];
            next.mask[i+span] = stage_q[st].mask[i];
          end
        end
      end
      stage_q[st+1] <= next;
    end
  end

  block_t out_block;
  logic   out_block_valid;

  // Rounds fire only with room counted, so the output FIFO always takes them
  /* verilator lint_off PINCONNECTEMPTY */
  opw_fifo #(
      .T    (block_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (stage_q[Stages]),
      .in_valid_i (stage_valid_q[Stages]),
      .in_ready_o (),
      .out_data_o (out_block),
      .out_valid_o(out_block_valid),
      .out_ready_i(out_ready_i),
      .count_o    (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign out_o       = out_block.elem;
  assign out_mask_o  = out_block.mask;
  assign out_end_o   = out_block.end_mark;
  assign out_valid_o = out_block_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  sorted_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_mask_o[0] && Width > 1 && out_mask_o[Width-1] |->
      out_o[0].code <= out_o[Width-1].code);

  mask_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> ((out_mask_o + 1'b1) & out_mask_o) == '0);

  tie_only_narrow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tie_req_valid_o |-> narrow_i);
`endif

endmodule
