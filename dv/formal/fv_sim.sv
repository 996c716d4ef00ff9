// =============================================================================
// fv_sim.sv : Random stimulus for the formal wrappers under Verilator
// =============================================================================

module fv_sim;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned ArbN = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  logic                flush;
  logic [         3:0] fifo_data;
  logic                fifo_valid;
  logic                fifo_ready;
  logic [ArbN-1:0][1:0] arb_data;
  logic [ArbN-1:0]     arb_valid;
  logic                arb_ready;
  logic [ArbN-1:0]     arb_taken;
  logic [        31:0] secded_data;
  logic [         5:0] secded_first;
  logic [         5:0] secded_second;
  logic [         1:0] secded_errors;

  // Arbiter requesters hold their request until it is taken
  assign arb_taken = fv_sim.u_arb.req_ready;

  always_ff @(posedge clk) begin
    flush         <= ($urandom % 64) == 0;
    fifo_data     <= 4'($urandom);
    fifo_valid    <= ($urandom % 3) != 0;
    fifo_ready    <= ($urandom % 3) != 0;
    arb_ready     <= ($urandom % 4) != 0;
    secded_data   <= $urandom;
    secded_first  <= 6'($urandom % 39);
    secded_second <= 6'($urandom % 39);
    secded_errors <= 2'($urandom % 3);
    for (int i = 0; i < ArbN; i++) begin
      if (!arb_valid[i] || arb_taken[i]) begin
        arb_valid[i] <= ($urandom % 2) != 0;
        arb_data[i]  <= 2'($urandom);
      end
    end
  end

  initial begin
    flush     = 1'b0;
    arb_valid = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(posedge clk);
    $display("fv_sim: %0d cycles without an assertion failure", Cycles);
    $finish;
  end

  // ===========================================================================
  // Wrappers
  // ===========================================================================

  fv_fifo #(
      .Depth(4)
  ) u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_data_i  (fifo_data),
      .in_valid_i (fifo_valid),
      .out_ready_i(fifo_ready)
  );

  fv_fifo #(
      .Depth(4),
      .Width(1025)
  ) u_fifo_ram (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_data_i  (fifo_data),
      .in_valid_i (fifo_valid),
      .out_ready_i(fifo_ready)
  );

  fv_rr_arb #(
      .N(ArbN)
  ) u_arb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_data_i (arb_data),
      .req_valid_i(arb_valid),
      .out_ready_i(arb_ready)
  );

  fv_secded u_secded (
      .clk_i   (clk),
      .data_i  (secded_data),
      .first_i (secded_first),
      .second_i(secded_second),
      .errors_i(secded_errors)
  );

endmodule
