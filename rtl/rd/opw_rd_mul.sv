// =============================================================================
// opw_rd_mul.sv : 64 x 16-bit multiplier for scan addresses
// =============================================================================

module opw_rd_mul (
    input  logic        clk_i,
    input  logic        rst_sync_ni,
    input  logic        start_i,
    input  logic [63:0] a_i,
    input  logic [15:0] b_i,
    output logic        busy_o,
    output logic [63:0] product_o
);

  logic rst_ni;

  opw_rst_pipe u_rst_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_sync_ni),
      .rst_no(rst_ni)
  );

  logic [63:0]       a_q;
  logic [15:0]       b_q;
  logic [ 3:0][31:0] part_q;
  logic [63:0]       product_q;
  logic [ 1:0]       wait_q;

  // Operands, four 16 x 16 partial products, then their sum
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      a_q <= a_i;
      b_q <= b_i;
    end
    for (int k = 0; k < 4; k++) part_q[k] <= a_q[16*k+:16] * b_q;
    product_q <= 64'(part_q[0]) + 64'({part_q[1], 16'd0}) + {part_q[2], 32'd0} +
        {part_q[3][15:0], 48'd0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (start_i) begin
      wait_q <= 2'd3;
    end else if (wait_q != '0) begin
      wait_q <= wait_q - 2'd1;
    end
  end

  assign busy_o    = (wait_q != '0);
  assign product_o = product_q;

endmodule
