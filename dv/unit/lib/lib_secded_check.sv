// =============================================================================
// lib_secded_check.sv : SEC-DED single and double error sweep
// =============================================================================

module lib_secded_check (
    output int errors_o,
    output int checks_o,
    output bit done_o
);

  logic [31:0] data;
  logic [38:0] code;
  logic [38:0] received;
  logic [31:0] decoded;
  logic        corrected;
  logic        uncorrectable;

  opw_secded_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  opw_secded_dec u_dec (
      .code_i         (received),
      .data_o         (decoded),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  int errors;
  int checks;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("secded: data %08h: %s", data, what);
  endtask

  task automatic check_word(logic [31:0] value, int doubles);
    int a;
    int b;
    data = value;
    #1;

    // Systematic code and clean decode
    if (code[31:0] !== value) fail("code does not carry the data bits");
    received = code;
    #1;
    checks++;
    if (decoded !== value || corrected || uncorrectable) fail("clean word flagged or changed");

    // Every single-bit error
    for (int i = 0; i < 39; i++) begin
      received = code ^ (39'(1) << i);
      #1;
      checks++;
      if (decoded !== value || !corrected || uncorrectable) begin
        fail($sformatf("single error at bit %0d not corrected", i));
      end
    end

    // Double-bit errors, every pair when doubles is 0, else a random set
    if (doubles == 0) begin
      for (int i = 0; i < 39; i++) begin
        for (int j = i + 1; j < 39; j++) begin
          received = code ^ (39'(1) << i) ^ (39'(1) << j);
          #1;
          checks++;
          if (!uncorrectable || corrected)
            fail($sformatf("double error at bits %0d, %0d missed", i, j));
        end
      end
    end
    for (int n = 0; n < doubles; n++) begin
      a = $urandom_range(38);
      do b = $urandom_range(38); while (b == a);
      received = code ^ (39'(1) << a) ^ (39'(1) << b);
      #1;
      checks++;
      if (!uncorrectable || corrected)
        fail($sformatf("double error at bits %0d, %0d missed", a, b));
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    done_o = 1'b0;
    check_word(32'h0000_0000, 0);
    check_word(32'hFFFF_FFFF, 0);
    check_word(32'hA5C3_0F96, 0);
    for (int i = 0; i < 32; i++) check_word(32'(1) << i, 20);
    for (int n = 0; n < 300; n++) check_word($urandom(), 20);
    done_o = 1'b1;
  end

  assign errors_o = errors;
  assign checks_o = checks;

endmodule
