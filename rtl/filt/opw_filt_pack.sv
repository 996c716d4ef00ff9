// =============================================================================
// opw_filt_pack.sv : Record drop and dense lane repacking
// =============================================================================

module opw_filt_pack
  import opw_pkg::*;
  import opw_filt_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             active_i,
    input  logic             pass_all_i,
    input  logic             reject_all_i,
    input  logic       [2:0] record_lanes_i,
    input  tile_mask_t       mask_i,
    input  logic             mask_valid_i,
    output logic             mask_ready_o,
    input  slot_beat_t       rec_i,
    input  logic             rec_valid_i,
    output logic             rec_ready_o,
    output slot_beat_t       rec_o,
    output logic             rec_valid_o,
    input  logic             rec_ready_i
);

  localparam int unsigned QueueBits = 2 * TileRows;
  localparam int unsigned HeldLanes = LanesPerBeat - 1;
  localparam int unsigned JoinLanes = HeldLanes + LanesPerBeat;

  typedef logic [LaneBytes*8-1:0] lane_t;

  // ===========================================================================
  // Selection bits
  // ===========================================================================

  logic [QueueBits-1:0] bits_q;
  logic [          7:0] bit_count_q;
  logic [ TileRows-1:0] row_mask;
  logic                 take;
  logic [          2:0] starts;

  assign mask_ready_o = active_i && (bit_count_q <= 8'(TileRows));
  assign row_mask     = (mask_i.rows >= 7'(TileRows)) ? '1 : ((TileRows'(1) << mask_i.rows) - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q      <= '0;
      bit_count_q <= '0;
    end else if (flush_i) begin
      bits_q      <= '0;
      bit_count_q <= '0;
    end else begin
      logic [QueueBits-1:0] rest;
      logic [          7:0] rest_count;
      rest       = bits_q;
      rest_count = bit_count_q;
      if (take && !pass_all_i && !reject_all_i) begin
        rest       = bits_q >> starts;
        rest_count = bit_count_q - 8'(starts);
      end
      if (mask_valid_i && mask_ready_o) begin
        rest       = rest | (QueueBits'(mask_i.bits & row_mask) << rest_count);
        rest_count = rest_count + 8'(mask_i.rows);
      end
      bits_q      <= rest;
      bit_count_q <= rest_count;
    end
  end

  // ===========================================================================
  // Lane keep flags
  // ===========================================================================

  logic [             2:0] lane_pos_q;
  logic                    keep_q;
  logic [LanesPerBeat-1:0] keep;
  logic [LanesPerBeat-1:0] present;
  logic [             2:0] next_pos;
  logic                    next_keep;

  function automatic logic [2:0] advance(logic [2:0] pos, logic [2:0] lanes);
    return (pos + 3'd1 == lanes) ? 3'd0 : pos + 3'd1;
  endfunction

  always_comb begin
    logic [2:0] pos;
    logic       current;
    pos     = lane_pos_q;
    current = keep_q;
    starts  = '0;
    for (int i = 0; i < LanesPerBeat; i++) begin
      present[i] = (3'(i) < rec_i.lanes);
      if (present[i] && pos == '0) begin
        if (pass_all_i) current = 1'b1;
        else if (reject_all_i) current = 1'b0;
        else current = bits_q[7'(starts)];
        starts = starts + 3'd1;
      end
      keep[i] = present[i] && current;
      if (present[i]) pos = advance(pos, record_lanes_i);
    end
    next_pos  = pos;
    next_keep = current;
  end

  // ===========================================================================
  // Repacking
  // ===========================================================================

  lane_t [HeldLanes-1:0] held_q;
  logic  [          2:0] held_count_q;
  logic                  eop_pending_q;
  beat_t                 out_data_q;
  logic  [          2:0] out_lanes_q;
  logic                  out_eop_q;
  logic                  out_valid_q;
  logic                  out_free;
  logic                  bits_ok;
  lane_t [JoinLanes-1:0] joined;
  logic  [          3:0] total;

  assign bits_ok = pass_all_i || reject_all_i || (8'(starts) <= bit_count_q);
  assign out_free = !out_valid_q || rec_ready_i;
  assign rec_ready_o = active_i && !eop_pending_q && out_free && bits_ok;
  assign take = rec_valid_i && rec_ready_o;

  // Kept lanes move to the front first, then go in behind the held lanes.
  // Two small steps cost far less than placing each lane at a running offset.
  lane_t [LanesPerBeat-1:0] front;
  logic  [             2:0] kept;

  always_comb begin
    logic [LanesPerBeat-1:0][2:0] rank;
    kept = '0;
    for (int i = 0; i < LanesPerBeat; i++) begin
      rank[i] = kept;
      if (keep[i]) kept = kept + 3'd1;
    end
    front = '0;
    for (int q = 0; q < LanesPerBeat; q++) begin
      for (int i = LanesPerBeat - 1; i >= q; i--) begin
        if (keep[i] && rank[i] == 3'(q)) front[q] = rec_i.data[LaneBytes*8*i+:LaneBytes*8];
      end
    end
  end

  always_comb begin
    unique case (held_count_q)
      3'd0:    joined = {lane_t'(0), lane_t'(0), lane_t'(0), front};
      3'd1:    joined = {lane_t'(0), lane_t'(0), front, held_q[0]};
      3'd2:    joined = {lane_t'(0), front, held_q[1], held_q[0]};
      default: joined = {front, held_q[2], held_q[1], held_q[0]};
    endcase
    total = 4'(held_count_q) + 4'(kept);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_pos_q    <= '0;
      keep_q        <= 1'b0;
      held_count_q  <= '0;
      eop_pending_q <= 1'b0;
      out_valid_q   <= 1'b0;
      out_lanes_q   <= '0;
      out_eop_q     <= 1'b0;
    end else if (flush_i) begin
      lane_pos_q    <= '0;
      keep_q        <= 1'b0;
      held_count_q  <= '0;
      eop_pending_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      if (rec_valid_o && rec_ready_i) out_valid_q <= 1'b0;

      if (eop_pending_q && out_free) begin
        out_lanes_q   <= held_count_q;
        out_eop_q     <= 1'b1;
        out_valid_q   <= 1'b1;
        held_count_q  <= '0;
        eop_pending_q <= 1'b0;
      end

      if (take) begin
        lane_pos_q <= rec_i.eop ? 3'd0 : next_pos;
        keep_q     <= next_keep;
        if (total >= 4'(LanesPerBeat)) begin
          out_lanes_q   <= 3'(LanesPerBeat);
          out_eop_q     <= rec_i.eop && (total == 4'(LanesPerBeat));
          out_valid_q   <= 1'b1;
          held_count_q  <= 3'(total - 4'(LanesPerBeat));
          eop_pending_q <= rec_i.eop && (total > 4'(LanesPerBeat));
        end else if (rec_i.eop) begin
          out_lanes_q  <= 3'(total);
          out_eop_q    <= 1'b1;
          out_valid_q  <= 1'b1;
          held_count_q <= '0;
        end else begin
          held_count_q <= 3'(total);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (eop_pending_q && out_free) out_data_q <= beat_t'(held_q);
    if (take) begin
      if (total >= 4'(LanesPerBeat) || rec_i.eop) begin
        out_data_q <= {joined[3], joined[2], joined[1], joined[0]};
      end
      for (int j = 0; j < HeldLanes; j++) begin
        if (total >= 4'(LanesPerBeat)) held_q[j] <= joined[LanesPerBeat+j];
        else held_q[j] <= joined[j];
      end
    end
  end

  assign rec_o       = '{data: out_data_q, lanes: out_lanes_q, eos: 1'b0, eop: out_eop_q};
  assign rec_valid_o = out_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  held_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held_count_q) <= HeldLanes);

  bit_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(bit_count_q) <= QueueBits);

  no_sorted_sets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_i |-> !rec_i.eos);

  output_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && !rec_ready_i && !flush_i |=> rec_valid_o && $stable(
      rec_o
  ));

  eop_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && rec_i.eop |-> next_pos == '0);
`endif

endmodule
