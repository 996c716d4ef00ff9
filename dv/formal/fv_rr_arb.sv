// =============================================================================
// fv_rr_arb.sv : Formal wrapper of opw_rr_arb with a wait bound
// =============================================================================

module fv_rr_arb #(
    parameter int unsigned N = 4
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [N-1:0][1:0]      req_data_i,
    input logic [N-1:0]           req_valid_i,
    input logic                   out_ready_i
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

  logic [       N-1:0] req_ready;
  logic [         1:0] out_data;
  logic                out_valid;
  logic [IdxWidth-1:0] out_index;

  opw_rr_arb #(
      .T(logic [1:0]),
      .N(N)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i (req_data_i),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready),
      .out_data_o (out_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_index_o(out_index)
  );

  // ===========================================================================
  // Grants taken by others while a requester waits
  // ===========================================================================

  logic [N-1:0][2:0] passed_q;
  logic [N-1:0]      valid_q;
  logic [N-1:0][1:0] data_q;
  logic              transfer;

  assign transfer = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
      valid_q  <= '0;
      data_q   <= '0;
    end else begin
      valid_q <= req_valid_i & ~req_ready;
      data_q  <= req_data_i;
      for (int i = 0; i < N; i++) begin
        if (!req_valid_i[i] || req_ready[i]) begin
          passed_q[i] <= '0;
        end else if (transfer && passed_q[i] != 3'd7) begin
          passed_q[i] <= passed_q[i] + 3'd1;
        end
      end
    end
  end

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

`ifdef FORMAL
  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Requesters hold their request and data until it is taken
  always_comb begin
    if (rst_ni && !first_q) begin
      for (int i = 0; i < N; i++) begin
        if (valid_q[i]) begin
          assume (req_valid_i[i]);
          assume (req_data_i[i] == data_q[i]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      ready_onehot : assert ((req_ready & (req_ready - N'(1))) == '0);
      grant_requested : assert (!out_valid || req_valid_i[out_index]);
      data_of_winner : assert (!out_valid || out_data == req_data_i[out_index]);
      ready_to_winner : assert (req_ready == (transfer ? (N'(1) << out_index) : '0));
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_wait
    always_comb begin
      if (rst_ni && !first_q) wait_bound : assert (32'(passed_q[i]) < N);
    end
  end
`else
  ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_ready));
  grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid || req_valid_i[out_index]);
  data_of_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !out_valid || out_data == req_data_i[out_index]);
  ready_to_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_ready == (transfer ? (N'(1) << out_index) : '0));
  for (genvar i = 0; i < N; i++) begin : g_wait
    wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(passed_q[i]) < N);
  end
`endif

endmodule
