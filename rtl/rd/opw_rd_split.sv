// =============================================================================
// opw_rd_split.sv : Read request to page-bounded burst splitter
// =============================================================================

module opw_rd_split
  import opw_pkg::*;
#(
    parameter int unsigned CountWidth = 16,
    parameter type         meta_t     = logic
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   drop_i,
    input  addr_t                  req_addr_i,
    input  logic  [CountWidth-1:0] req_beats_i,
    input  meta_t                  req_meta_i,
    input  logic                   req_valid_i,
    output logic                   req_ready_o,
    output addr_t                  burst_addr_o,
    output logic  [           4:0] burst_beats_o,
    output logic                   burst_last_o,
    output meta_t                  burst_meta_o,
    output logic                   burst_valid_o,
    input  logic                   burst_ready_i
);

  localparam int unsigned BeatAddrWidth = AxiAddrWidth - 6;
  localparam int unsigned PageBeats = PageBytes / BeatBytes;

  logic                      active_q;
  logic  [BeatAddrWidth-1:0] beat_addr_q;
  logic  [   CountWidth-1:0] left_q;
  meta_t                     meta_q;
  logic  [              6:0] to_page;
  logic  [              4:0] beats;
  logic                      take;
  logic                      finish;

  // ===========================================================================
  // Next burst
  // ===========================================================================

  assign to_page = 7'(PageBeats) - 7'(beat_addr_q[5:0]);

  always_comb begin
    beats = 5'(MaxBurstBeats);
    if (left_q < CountWidth'(MaxBurstBeats)) beats = 5'(left_q);
    if (7'(beats) > to_page) beats = 5'(to_page);
  end

  assign burst_addr_o = {beat_addr_q, 6'd0};
  assign burst_beats_o = beats;
  assign burst_last_o = (left_q == CountWidth'(beats));
  assign burst_meta_o = meta_q;
  assign burst_valid_o = active_q && !drop_i;

  assign take = burst_valid_o && burst_ready_i;
  assign finish = drop_i || (take && burst_last_o);

  // A request of zero beats is taken and produces nothing. Ready stays low
  // until the first cycle after reset.
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  assign req_ready_o = alive_q && (!active_q || finish);

  // ===========================================================================
  // Request state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (req_ready_o) begin
      active_q <= req_valid_i && (req_beats_i != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_ready_o && req_valid_i) begin
      beat_addr_q <= req_addr_i[AxiAddrWidth-1:6];
      left_q      <= req_beats_i;
      meta_q      <= req_meta_i;
    end else if (take) begin
      beat_addr_q <= beat_addr_q + BeatAddrWidth'(beats);
      left_q      <= left_q - CountWidth'(beats);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  burst_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> (7'(beat_addr_q[5:0]) + 7'(beats)) <= 7'(PageBeats));

  burst_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> beats != 5'd0 && beats <= 5'(MaxBurstBeats));

  request_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && req_ready_o |-> req_addr_i[5:0] == 6'd0);
`endif

endmodule
