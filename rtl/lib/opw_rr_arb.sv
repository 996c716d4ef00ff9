// =============================================================================
// opw_rr_arb.sv : Round-robin arbiter with data multiplexer
// =============================================================================

module opw_rr_arb #(
    parameter type T = logic,
    parameter int unsigned N = 2,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  T     [       N-1:0] req_data_i,
    input  logic [       N-1:0] req_valid_i,
    output logic [       N-1:0] req_ready_o,
    output T                    out_data_o,
    output logic                out_valid_o,
    input  logic                out_ready_i,
    output logic [IdxWidth-1:0] out_index_o
);

  logic [IdxWidth-1:0] last_q;
  logic [IdxWidth-1:0] locked_index_q;
  logic                locked_q;
  logic [       N-1:0] above_last;
  logic [       N-1:0] masked;
  logic [IdxWidth-1:0] pick_masked;
  logic [IdxWidth-1:0] pick_any;
  logic [IdxWidth-1:0] winner;
  logic                transfer;

  // ===========================================================================
  // Grant
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < N; i++) begin
      above_last[i] = (i > 32'(last_q));
    end
  end

  assign masked = req_valid_i & above_last;

  always_comb begin
    pick_masked = '0;
    pick_any    = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked[i]) pick_masked = IdxWidth'(i);
      if (req_valid_i[i]) pick_any = IdxWidth'(i);
    end
  end

  // A stalled grant is kept even if a requester with higher priority arrives,
  // so that out_data_o stays stable until the transfer
  always_comb begin
    if (locked_q) begin
      winner = locked_index_q;
    end else if (masked != '0) begin
      winner = pick_masked;
    end else begin
      winner = pick_any;
    end
  end

  assign out_valid_o = |req_valid_i;
  assign out_data_o  = req_data_i[winner];
  assign out_index_o = winner;
  assign transfer    = out_valid_o && out_ready_i;

  always_comb begin
    req_ready_o         = '0;
    req_ready_o[winner] = out_ready_i && req_valid_i[winner];
  end

  // ===========================================================================
  // Pointer
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q         <= IdxWidth'(N - 1);
      locked_q       <= 1'b0;
      locked_index_q <= '0;
    end else begin
      locked_q       <= out_valid_o && !out_ready_i;
      locked_index_q <= winner;
      if (transfer) last_q <= winner;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [N-1:0] grant;

  always_comb begin
    grant = '0;
    if (out_valid_o) grant[winner] = 1'b1;
  end

  grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> req_valid_i[winner]);

  ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_ready_o));

  out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_index_o
  ) && $stable(
      out_data_o
  ));
`endif

endmodule
