// =============================================================================
// opw_merge_tie.sv : Full-key compare of two tied leaf heads
// =============================================================================

module opw_merge_tie
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                 clk_i,
    input  logic                                 rst_sync_ni,
    input  logic                                 flush_next_i,
    input  slot_lanes_t                          slot_lanes_i,
    // compare requests
    input  tie_req_t                             tie_req_i,
    input  leaf_t                                tie_node_i,
    input  logic                                 tie_req_valid_i,
    output logic                                 tie_req_ready_o,
    // storage reads on copies 1 and 2
    output logic                                 read_o,
    output logic        [1:0][StoreRowWidth-1:0] read_even_o,
    output logic        [1:0][StoreRowWidth-1:0] read_odd_o,
    input  beat_t       [1:0]                    read_even_data_i,
    input  beat_t       [1:0]                    read_odd_data_i,
    // results
    output logic                                 tie_done_o,
    output leaf_t                                tie_done_node_o,
    output logic                                 tie_a_first_o,
    output code_t                                tie_code_o,
    output logic                                 busy_o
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

  localparam int unsigned TieStages = 5;
  localparam int unsigned WindowLanes = 2 * LanesPerBeat;

  // Key bytes of a record, row ID included
  function automatic key_t key_of(beat_t even, beat_t odd, logic odd_first, logic [1:0] lane);
    logic [WindowLanes*LaneWidth-1:0] window;
    window = odd_first ? {even, odd} : {odd, even};
    return window[32'(lane)*LaneWidth+:KeyBytes*8];
  endfunction

  // ===========================================================================
  // Request pipeline
  // ===========================================================================

  tie_req_t [TieStages-1:0] tie_q;
  leaf_t    [TieStages-1:0] tie_node_q;
  logic     [TieStages-1:0] tie_valid_q;

  // One compare starts every cycle: request, two cycles of storage read,
  // record capture, then the first chunk that differs
  assign tie_req_ready_o = !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tie_valid_q <= '0;
    end else if (flush_i) begin
      tie_valid_q <= '0;
    end else begin
      tie_valid_q <= {tie_valid_q[TieStages-2:0], tie_req_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tie_q[0]      <= tie_req_i;
    tie_node_q[0] <= tie_node_i;
    for (int st = 1; st < int'(TieStages); st++) begin
      tie_q[st]      <= tie_q[st-1];
      tie_node_q[st] <= tie_node_q[st-1];
    end
  end

  assign read_o = tie_valid_q[0];
  assign {read_even_o[0], read_odd_o[0]} = rows_of(
      tie_q[0].leaf_a, tie_q[0].lane_a[StoreLaneWidth-1:2]
  );
  assign {read_even_o[1], read_odd_o[1]} = rows_of(
      tie_q[0].leaf_b, tie_q[0].lane_b[StoreLaneWidth-1:2]
  );

  assign busy_o = (tie_valid_q != '0);

  // ===========================================================================
  // Key capture and first differing chunk
  // ===========================================================================

  key_t         key_a_q;
  key_t         key_b_q;
  logic         differ_q;
  chunk_index_t index_q;
  value_t       value_a_q;
  value_t       value_b_q;

  always_ff @(posedge clk_i) begin
    key_t         key_a;
    key_t         key_b;
    logic         differ;
    chunk_index_t index;
    key_a_q <= key_of(
        read_even_data_i[0], read_odd_data_i[0], tie_q[2].lane_a[2], tie_q[2].lane_a[1:0]
    );
    key_b_q <= key_of(
        read_even_data_i[1], read_odd_data_i[1], tie_q[2].lane_b[2], tie_q[2].lane_b[1:0]
    );

    key_a  = record_key(key_a_q, slot_lanes_i);
    key_b  = record_key(key_b_q, slot_lanes_i);
    differ = 1'b0;
    index  = '0;
    for (int c = KeyChunks - 1; c >= 0; c--) begin
      if (key_chunk(key_a, c) != key_chunk(key_b, c)) begin
        differ = 1'b1;
        index  = chunk_index_t'(c);
      end
    end
    differ_q  <= differ;
    index_q   <= index;
    value_a_q <= key_chunk(key_a, 32'(index));
    value_b_q <= key_chunk(key_b, 32'(index));
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  // Equal keys go out in rank order. The loser's new code is taken against
  // the winner, whose key it then follows.
  logic a_less;
  logic a_first;

  assign a_less = value_a_q < value_b_q;

  always_comb begin
    a_first    = rank_of(tie_q[TieStages-1].leaf_a) < rank_of(tie_q[TieStages-1].leaf_b);
    tie_code_o = '0;
    if (differ_q) begin
      a_first    = a_less;
      tie_code_o = chunk_code(index_q, a_less ? value_b_q : value_a_q);
    end
  end

  assign tie_done_o      = tie_valid_q[TieStages-1];
  assign tie_done_node_o = tie_node_q[TieStages-1];
  assign tie_a_first_o   = a_first;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  done_from_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tie_done_o |-> $past(
      tie_req_valid_i, TieStages
  ));
`endif

endmodule
