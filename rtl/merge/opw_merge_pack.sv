// =============================================================================
// opw_merge_pack.sv : Lane packer from records to 64-byte beats
// =============================================================================

module opw_merge_pack
  import opw_pkg::*;
  import opw_merge_pkg::*;
#(
    // Every unit module takes the configuration, whether or not it reads a field
    /* verilator lint_off UNUSEDPARAM */
    parameter opw_cfg_t Cfg = OpwDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic       clk_i,
    input  logic       rst_sync_ni,
    input  logic       flush_next_i,
    input  pack_item_t item_i,
    input  logic       item_valid_i,
    output logic       item_ready_o,
    // set order and flags, one entry a set
    input  set_info_t  set_info_i,
    input  logic       set_info_valid_i,
    output logic       set_info_pop_o,
    output out_beat_t  beat_o,
    output logic       beat_valid_o,
    input  logic       beat_ready_i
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

  localparam int unsigned BufferLanes = 12;
  localparam int unsigned CountWidth = $clog2(BufferLanes + 1);

  lane_t     [BufferLanes-1:0] buffer_q;
  logic      [ CountWidth-1:0] count_q;
  logic                        end_pending_q;
  logic      [           15:0] records_q;
  out_beat_t                   beat_q;
  logic                        beat_valid_q;

  logic                        load_beat;
  logic                        emit;
  logic                        emit_last;
  logic      [ CountWidth-1:0] emit_lanes;
  logic      [ CountWidth-1:0] kept;
  logic                        accept;

  // ===========================================================================
  // Emit and accept
  // ===========================================================================

  // A full beat is held back until more lanes follow, so that the last beat of
  // a set can still carry eos
  assign load_beat = !beat_valid_q || beat_ready_i;

  always_comb begin
    emit       = 1'b0;
    emit_last  = 1'b0;
    emit_lanes = '0;
    if (load_beat) begin
      if (end_pending_q) begin
        if (count_q > CountWidth'(LanesPerBeat)) begin
          emit       = 1'b1;
          emit_lanes = CountWidth'(LanesPerBeat);
        end else if (set_info_valid_i) begin
          emit       = 1'b1;
          emit_last  = 1'b1;
          emit_lanes = count_q;
        end
      end else if (count_q > CountWidth'(LanesPerBeat)) begin
        emit       = 1'b1;
        emit_lanes = CountWidth'(LanesPerBeat);
      end
    end
  end

  assign kept = count_q - emit_lanes;
  assign item_ready_o = !end_pending_q && !flush_i && (32'(kept) + SlotLanes <= BufferLanes);
  assign accept = item_valid_i && item_ready_o;
  assign set_info_pop_o = emit_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      end_pending_q <= 1'b0;
      records_q     <= '0;
    end else if (flush_i) begin
      count_q       <= '0;
      end_pending_q <= 1'b0;
      records_q     <= '0;
    end else begin
      count_q <= kept + ((accept && !item_i.end_mark) ? CountWidth'(item_i.count) : '0);
      if (emit_last) begin
        end_pending_q <= 1'b0;
        records_q     <= '0;
      end else if (accept && item_i.end_mark) begin
        end_pending_q <= 1'b1;
      end else if (accept) begin
        records_q <= records_q + 16'(item_i.records);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < BufferLanes; i++) begin
      if (i < int'(kept)) begin
        buffer_q[i] <= buffer_q[i+32'(emit_lanes)];
      end else if (i < int'(kept) + PackLanes) begin
        buffer_q[i] <= item_i.data[(i-32'(kept))*LaneWidth+:LaneWidth];
      end
    end
  end

  // ===========================================================================
  // Output beat
  // ===========================================================================

  // The output register is kept through a flush so that a beat on offer completes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (load_beat) begin
      beat_valid_q <= emit && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_beat && emit) begin
      for (int j = 0; j < LanesPerBeat; j++) begin
        beat_q.beat.data[j*LaneWidth+:LaneWidth] <=
            (j < int'(emit_lanes)) ? buffer_q[j] : lane_t'(0);
      end
      beat_q.beat.lanes        <= 3'(emit_lanes);
      beat_q.beat.eos          <= emit_last;
      beat_q.beat.eop          <= emit_last && set_info_i.pass_last;
      beat_q.set_end.records   <= records_q;
      beat_q.set_end.run_last  <= set_info_i.run_last;
      beat_q.set_end.pass_last <= emit_last && set_info_i.pass_last;
    end
  end

  assign beat_o       = beat_q;
  assign beat_valid_o = beat_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= BufferLanes);

  beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ));
`endif

endmodule
