// =============================================================================
// opw_norm_pack.sv : Dense lane packing of record groups into beats
// =============================================================================

module opw_norm_pack
  import opw_pkg::*;
  import opw_norm_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_sync_ni,
    input  logic       flush_i,
    input  group_t     group_i,
    input  logic       group_valid_i,
    output logic       group_ready_o,
    output slot_beat_t rec_o,
    output logic       rec_valid_o,
    input  logic       rec_ready_i
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  localparam int unsigned BufferLanes = 2 * LanesPerBeat;

  // Lanes wait here until a beat is full. A group of up to five lanes is
  // taken while at most three lanes are left after this cycle's beat.
  lane_t [BufferLanes-1:0] buffer_q;
  logic  [            3:0] count_q;
  logic                    ending_q;  // last group taken, flush what is left
  logic                    out_valid_q;

  logic                    out_free;
  logic                    emit;
  logic  [            2:0] emit_lanes;
  logic                    emit_eop;
  logic  [            3:0] left;
  logic                    take;

  assign out_free      = !out_valid_q || rec_ready_i;
  assign emit_lanes    = (count_q >= 4'(LanesPerBeat)) ? 3'(LanesPerBeat) : count_q[2:0];
  assign emit_eop      = ending_q && (count_q <= 4'(LanesPerBeat));
  assign emit          = out_free && ((count_q >= 4'(LanesPerBeat)) || ending_q);
  assign left          = count_q - (emit ? 4'(emit_lanes) : 4'd0);
  assign take          = group_valid_i && group_ready_o;

  assign group_ready_o = !ending_q && (left <= 4'(BufferLanes - GroupLanes));

  // Shift out the emitted lanes, then append the new group behind the rest
  lane_t [BufferLanes-1:0] shifted;
  lane_t [BufferLanes-1:0] buffer_d;

  always_comb begin
    shifted = emit ? (buffer_q >> (LanesPerBeat * LaneBytes * 8)) : buffer_q;
    if (emit && emit_lanes != 3'(LanesPerBeat)) shifted = '0;
    buffer_d = shifted;
    if (take) begin
      for (int l = 0; l < BufferLanes; l++) begin
        for (int g = 0; g < GroupLanes; g++) begin
          if (4'(l) == left + 4'(g) && 3'(g) < group_i.count) buffer_d[l] = group_i.lanes[g];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      ending_q    <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      count_q     <= '0;
      ending_q    <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      count_q <= left + (take ? 4'(group_i.count) : 4'd0);
      if (take && group_i.last) ending_q <= 1'b1;
      else if (emit && emit_eop) ending_q <= 1'b0;
      if (emit) out_valid_q <= 1'b1;
      else if (rec_ready_i) out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    buffer_q <= buffer_d;
    if (emit) begin
      rec_o.data  <= {buffer_q[3], buffer_q[2], buffer_q[1], buffer_q[0]};
      rec_o.lanes <= emit_lanes;
      rec_o.eos   <= 1'b0;
      rec_o.eop   <= emit_eop;
    end
  end

  assign rec_valid_o = out_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= 4'(BufferLanes));

  // A kill drops the beat on offer, which the killed consumer drops as well
  rec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && !rec_ready_i && !flush_i |=> flush_i || rec_valid_o && $stable(
      rec_o
  ));

  partial_only_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && rec_o.lanes != 3'(LanesPerBeat) |-> rec_o.eop);
`endif

endmodule
