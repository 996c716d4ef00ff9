// =============================================================================
// opw_sched_route.sv : Record demux from the filter to an engine
// =============================================================================

module opw_sched_route
  import opw_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  rec_dest_e        dest_i,       // held for the whole pass
    input  slot_beat_t       rec_i,
    input  logic             rec_valid_i,
    output logic             rec_ready_o,
    output slot_beat_t       rec_o,
    output logic       [2:0] rec_valid_o,  // by rec_dest_e
    input  logic       [2:0] rec_ready_i
);

  assign rec_o = rec_i;

  always_comb begin
    rec_valid_o = '0;
    rec_ready_o = 1'b0;
    for (int d = 0; d < 3; d++) begin
      if (dest_i == rec_dest_e'(d)) begin
        rec_valid_o[d] = rec_valid_i;
        rec_ready_o    = rec_ready_i[d];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  dest_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_i && !rec_ready_o |=> $stable(
      dest_i
  ));

  one_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rec_valid_o));
`endif

endmodule
