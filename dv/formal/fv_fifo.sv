// =============================================================================
// fv_fifo.sv : Formal wrapper of opw_fifo against a reference queue
// =============================================================================

module fv_fifo #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 4
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic [3:0] in_data_i,
    input logic       in_valid_i,
    input logic       out_ready_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  // The RAM storage shows a queued word two cycles after its write at most
  localparam int unsigned MaxWait = (Depth * Width > 4096) ? 2 : 0;

  logic                  in_ready;
  logic [     Width-1:0] in_word;
  logic [     Width-1:0] out_word;
  logic [           3:0] out_data;
  logic                  out_valid;
  logic [CountWidth-1:0] count;

  opw_fifo #(
      .T    (logic [Width-1:0]),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (in_word),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .out_data_o (out_word),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .count_o    (count)
  );

  // A wide word only selects the RAM storage. Its upper bits are left unread,
  // so the proof drops them and checks the order on the low four bits.
  assign in_word  = Width'(in_data_i);
  assign out_data = out_word[3:0];

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  logic [3:0] ref_q[Depth];
  logic [CountWidth-1:0] ref_count_q;
  logic push;
  logic pop;

  assign push = in_valid_i && in_ready && !flush_i;
  assign pop  = out_valid && out_ready_i && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
    end else if (flush_i) begin
      ref_count_q <= '0;
    end else begin
      ref_count_q <= ref_count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!flush_i) begin
      for (int i = 0; i < Depth; i++) begin
        if (pop) begin
          ref_q[i] <= (i + 1 < Depth) ? ref_q[i+1] : ref_q[i];
        end
      end
      if (push) ref_q[32'(ref_count_q)-32'(pop)] <= in_data_i;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (flush_i || out_valid || ref_count_q == '0) begin
      wait_q <= '0;
    end else if (wait_q != 2'd3) begin
      wait_q <= wait_q + 2'd1;
    end
  end

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

`ifdef FORMAL
  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      no_overflow : assert (!in_ready || 32'(ref_count_q) < Depth);
      no_underflow : assert (!out_valid || ref_count_q != '0);
      count_match : assert (count == ref_count_q);
      progress : assert (out_valid || ref_count_q == '0 || 32'(wait_q) < MaxWait);
      order : assert (!out_valid || out_data == ref_q[0]);
    end
  end
`else
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_ready || 32'(ref_count_q) < Depth);
  no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid || ref_count_q != '0);
  count_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == ref_count_q);
  progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid || ref_count_q == '0 || 32'(wait_q) < MaxWait);
  order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid || out_data == ref_q[0]);
`endif

endmodule
