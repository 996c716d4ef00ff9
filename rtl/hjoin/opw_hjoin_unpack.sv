// =============================================================================
// opw_hjoin_unpack.sv : Record lanes to hash-join records
// =============================================================================

module opw_hjoin_unpack
  import opw_pkg::*;
  import opw_hjoin_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_sync_ni,
    input  logic                              start_i,
    input  logic       [           2:0]       slot_lanes_i,  // lanes a record, 1 to 5
    input  logic       [           7:0]       key_bytes_i,
    input  logic                              single_i,      // one record a cycle
    input  logic       [MaxKeyCols-1:0]       null_valid_i,
    input  logic       [MaxKeyCols-1:0][ 6:0] null_pos_i,
    input  logic       [MaxKeyCols-1:0]       null_last_i,
    // The end-of-set flag of sorted streams has no meaning for a join input
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_beat_t                        rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              rec_valid_i,
    output logic                              rec_ready_o,
    output hj_rec_t    [     Lanes-1:0]       out_o,
    output logic       [     Lanes-1:0][63:0] word_o,        // hash input of each lane
    output wide_t                             wide_o,        // whole record of lane 0
    output logic       [     Lanes-1:0]       out_valid_o,   // contiguous from lane 0
    input  logic                              out_take_i,
    output logic                              drained_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned BufLanes = 12;
  localparam int unsigned CountWidth = 4;
  localparam int unsigned LaneWidth = LaneBytes * 8;

  typedef logic [LaneWidth-1:0] lane_t;

  lane_t [BufLanes-1:0] buf_q;
  logic [CountWidth-1:0] count_q;
  logic eop_q;
  logic accept;
  logic [CountWidth-1:0] taken;
  logic [CountWidth-1:0] kept;

  assign rec_ready_o = !eop_q && (count_q <= CountWidth'(BufLanes - LanesPerBeat));
  assign accept      = rec_valid_i && rec_ready_o;
  assign drained_o   = eop_q && (count_q == '0);

  // ===========================================================================
  // Records offered
  // ===========================================================================

  function automatic logic key_is_null(
      logic [MaxSlotBytes*8-1:0] bytes, logic [MaxKeyCols-1:0] valid,
      logic [MaxKeyCols-1:0][6:0] pos, logic [MaxKeyCols-1:0] last);
    logic found;
    found = 1'b0;
    for (int c = 0; c < MaxKeyCols; c++) begin
      if (valid[c] && bytes[8*pos[c]+:8] == {7'd0, last[c]}) found = 1'b1;
    end
    return found;
  endfunction

  // Key words are folded as x = rotl(x, 5) ^ word, so word j of m is rotated
  // left by 5 (m - 1 - j). The constant part of each rotation is taken first.
  function automatic logic [63:0] fold_key(wide_t wide, logic [7:0] key_bytes);
    logic [ 3:0] words;
    logic [63:0] mixed;
    logic [63:0] word;
    words = 4'((key_bytes + 8'd7) >> 3);
    mixed = '0;
    for (int j = 0; j < MaxKeyWords; j++) begin
      for (int b = 0; b < 8; b++) word[8*(7-b)+:8] = wide[64*j+8*b+:8];
      if (4'(j) < words) mixed = mixed ^ ((word >> (5 * j)) | (word << (64 - 5 * j)));
    end
    return (mixed << (5 * (32'(words) - 1))) | (mixed >> (7'd64 - 7'(5 * (32'(words) - 1))));
  endfunction

  always_comb begin
    wide_t wide;
    out_o       = '0;
    out_valid_o = '0;
    word_o      = '0;
    taken       = '0;
    wide        = '0;
    for (int l = 0; l < 5; l++) wide[l*LaneWidth+:LaneWidth] = buf_q[l];
    wide_o = wide;

    if (slot_lanes_i == 3'd1) begin
      for (int l = 0; l < Lanes; l++) begin
        out_o[l].key = buf_q[l][63:0];
        out_o[l].row_id = buf_q[l][127:64];
        out_o[l].is_null =
            key_is_null((MaxSlotBytes * 8)'(buf_q[l]), null_valid_i, null_pos_i, null_last_i);
        out_valid_o[l] = (count_q > CountWidth'(l)) && (!single_i || l == 0);
        for (int b = 0; b < 8; b++) word_o[l][8*(7-b)+:8] = buf_q[l][8*b+:8];
      end
      for (int l = 0; l < Lanes; l++) begin
        if (out_valid_o[l]) taken = CountWidth'(l + 1);
      end
    end else begin
      out_o[0].key     = buf_q[0][63:0];
      out_o[0].row_id  = buf_q[slot_lanes_i-3'd1][127:64];
      out_o[0].is_null = key_is_null(wide, null_valid_i, null_pos_i, null_last_i);
      out_valid_o[0]   = count_q >= CountWidth'(slot_lanes_i);
      word_o[0]        = fold_key(wide, key_bytes_i);
      if (out_valid_o[0]) taken = CountWidth'(slot_lanes_i);
    end
  end

  // ===========================================================================
  // Lane buffer
  // ===========================================================================

  assign kept = out_take_i ? count_q - taken : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      eop_q   <= 1'b0;
    end else if (start_i) begin
      count_q <= '0;
      eop_q   <= 1'b0;
    end else begin
      count_q <= kept + (accept ? CountWidth'(rec_i.lanes) : '0);
      if (accept && rec_i.eop) eop_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_t [BufLanes-1:0] next;
    next = buf_q;
    if (out_take_i) begin
      for (int l = 0; l < BufLanes; l++) begin
        next[l] = (32'(l) + 32'(taken) < BufLanes) ? buf_q[l+32'(taken)] : '0;
      end
    end
    if (accept) begin
      for (int l = 0; l < LanesPerBeat; l++) begin
        if (32'(l) < 32'(rec_i.lanes)) next[32'(kept)+l] = rec_i.data[l*LaneWidth+:LaneWidth];
      end
    end
    buf_q <= next;
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  lanes_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> rec_i.lanes <= 3'd4 && (rec_i.lanes != 3'd0 || rec_i.eop));

  buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(BufLanes));

  take_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_take_i |-> out_valid_o[0]);

`endif

endmodule
