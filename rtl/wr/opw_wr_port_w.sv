// =============================================================================
// opw_wr_port_w.sv : Write DMA W beats in AW order
// =============================================================================

module opw_wr_port_w
  import opw_pkg::*;
#(
    parameter opw_cfg_t    Cfg      = OpwDefaultCfg,
    parameter int unsigned SrcWidth = 4,
    parameter type         single_t = logic
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // AW grant
    input  logic                      grant_i,
    input  logic     [  SrcWidth-1:0] grant_source_i,
    input  logic     [           4:0] grant_beats_i,
    input  logic                      grant_single_i,
    input  single_t                   grant_data_i,
    output logic                      order_ready_o,
    output logic                      single_ready_o,
    // beat sources
    input  beat_t    [NumStreams-1:0] stream_wdata_i,
    input  strb_t    [NumStreams-1:0] stream_wstrb_i,
    input  logic     [NumStreams-1:0] stream_wvalid_i,
    output logic     [NumStreams-1:0] stream_wtake_o,
    input  wr_beat_t                  burst_beat_i,
    input  logic                      burst_beat_valid_i,
    output logic                      burst_beat_pop_o,
    input  beat_t                     chain_beat_i,
    input  strb_t                     chain_beat_strb_i,
    input  logic                      chain_beat_valid_i,
    output logic                      chain_beat_pop_o,
    // AXI4 W channel
    output axi_w_t                    w_o,
    output logic                      w_valid_o,
    input  logic                      w_ready_i,
    output logic                      beat_o
);

  localparam int unsigned SrcChain = NumStreams + WrCtrlClients - 1;
  localparam int unsigned SrcBurst = NumStreams + WrCtrlClients + 1;

  typedef logic [SrcWidth-1:0] src_t;

  typedef struct packed {
    src_t       source;
    logic [4:0] beats;
  } worder_t;

  // Open FIFO counts are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  worder_t       worder_head;
  logic          worder_valid;
  logic          worder_pop;
  single_t       single_head;
  logic          single_valid;
  logic          single_pop;
  logic    [4:0] w_index_q;
  logic          w_load;
  logic          w_have;
  logic          w_last;
  logic          w_from_stream;
  logic          w_from_burst;
  logic          w_from_chain;
  axi_w_t        w_q;
  logic          w_valid_q;
  logic    [1:0] w_stream;

  opw_fifo #(
      .T    (worder_t),
      .Depth(Cfg.WrOutstanding)
  ) u_worder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  ('{source: grant_source_i, beats: grant_beats_i}),
      .in_valid_i (grant_i),
      .in_ready_o (order_ready_o),
      .out_data_o (worder_head),
      .out_valid_o(worder_valid),
      .out_ready_i(worder_pop),
      .count_o    ()
  );

  // Control and completion writes are rare, so two single beats are queued
  opw_fifo #(
      .T    (single_t),
      .Depth(2)
  ) u_single (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (grant_data_i),
      .in_valid_i (grant_i && grant_single_i),
      .in_ready_o (single_ready_o),
      .out_data_o (single_head),
      .out_valid_o(single_valid),
      .out_ready_i(single_pop),
      .count_o    ()
  );

  assign w_stream      = worder_head.source[1:0];
  assign w_from_stream = (32'(worder_head.source) < NumStreams);
  assign w_from_burst  = (worder_head.source == src_t'(SrcBurst));
  assign w_from_chain  = (worder_head.source == src_t'(SrcChain));
  assign w_load        = !w_valid_q || w_ready_i;
  assign w_last        = (w_index_q == worder_head.beats - 5'd1);

  always_comb begin
    w_have = single_valid;
    if (w_from_stream) w_have = stream_wvalid_i[w_stream];
    else if (w_from_burst) w_have = burst_beat_valid_i;
    else if (w_from_chain) w_have = chain_beat_valid_i;
    w_have = w_have && worder_valid;
  end

  assign worder_pop       = w_load && w_have && w_last;
  assign single_pop       = w_load && w_have && !w_from_stream && !w_from_burst && !w_from_chain;
  assign burst_beat_pop_o = w_load && w_have && w_from_burst;
  assign chain_beat_pop_o = w_load && w_have && w_from_chain;

  always_comb begin
    stream_wtake_o = '0;
    if (w_load && w_have && w_from_stream) stream_wtake_o[w_stream] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_index_q <= '0;
    end else if (w_load) begin
      w_valid_q <= w_have;
      if (w_have) w_index_q <= w_last ? 5'd0 : w_index_q + 5'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load && w_have) begin
      if (w_from_stream) begin
        w_q <= '{data: stream_wdata_i[w_stream], strb: stream_wstrb_i[w_stream], last: w_last};
      end else if (w_from_burst) begin
        w_q <= '{data: burst_beat_i.data, strb: burst_beat_i.strb, last: w_last};
      end else if (w_from_chain) begin
        w_q <= '{data: chain_beat_i, strb: chain_beat_strb_i, last: w_last};
      end else begin
        w_q <= '{data: single_head.data, strb: single_head.strb, last: 1'b1};
      end
    end
  end

  assign w_o       = w_q;
  assign w_valid_o = w_valid_q;
  assign beat_o    = w_valid_q && w_ready_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));

  burst_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_beat_pop_o |-> burst_beat_i.last == w_last);
`endif

endmodule
