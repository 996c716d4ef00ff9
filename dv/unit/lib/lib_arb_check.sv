// =============================================================================
// lib_arb_check.sv : opw_rr_arb against a round-robin model
// =============================================================================

module lib_arb_check #(
    parameter int unsigned N = 5
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    output int   errors_o,
    output int   transfers_o
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

  typedef logic [15:0] data_t;

  data_t [       N-1:0] req_data;
  logic  [       N-1:0] req_valid;
  logic  [       N-1:0] req_ready;
  data_t                out_data;
  logic                 out_valid;
  logic                 out_ready;
  logic  [IdxWidth-1:0] out_index;

  opw_rr_arb #(
      .T(data_t),
      .N(N)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_data_i (req_data),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .out_data_o (out_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_index_o(out_index)
  );

  int errors;
  int transfers;
  int cycle;
  int last_winner;
  int stalled_winner;
  int taken;
  int expected;
  int waited         [N];
  int serial         [N];

  assign errors_o    = errors;
  assign transfers_o = transfers;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("arbiter: cycle %0d: %s", cycle, what);
  endtask

  initial begin
    errors    = 0;
    transfers = 0;
    cycle     = 0;
    req_valid = '0;
    req_data  = '0;
    out_ready = 1'b0;

    forever begin
      @(negedge clk_i);
      cycle++;

      if (!rst_ni || !run_i) begin
        req_valid      = '0;
        out_ready      = 1'b0;
        last_winner    = N - 1;
        stalled_winner = -1;
        taken          = -1;
        for (int i = 0; i < N; i++) begin
          waited[i] = 0;
          serial[i] = 0;
        end
        continue;
      end

      // Requesters hold until taken; the load changes every 300 cycles
      if (taken >= 0) req_valid[taken] = 1'b0;
      taken = -1;
      for (int i = 0; i < N; i++) begin
        if (!req_valid[i]) begin
          req_valid[i] = ($urandom_range(99) < ((cycle / 300) % 2 ? 90 : 30));
          req_data[i]  = {4'(i), 12'(serial[i])};
        end
      end
      out_ready = ($urandom_range(99) < 70);
      #1;

      // Model: a stalled grant holds, else the first requester after the last winner
      expected = -1;
      if (stalled_winner >= 0) begin
        expected = stalled_winner;
      end else begin
        for (int k = 1; k <= N; k++) begin
          if (expected < 0 && req_valid[(last_winner+k)%N]) expected = (last_winner + k) % N;
        end
      end

      if (out_valid !== (req_valid != '0)) fail("out_valid is not the OR of the requests");
      if (out_valid) begin
        if (32'(out_index) != expected) begin
          fail($sformatf("granted %0d, model expects %0d", out_index, expected));
        end
        if (out_data !== req_data[out_index]) fail("data is not from the granted requester");
        if (req_ready !== (out_ready ? (N'(1) << out_index) : '0)) begin
          fail("ready is not the grant gated by out_ready");
        end
      end else if (req_ready != '0) begin
        fail("ready without a request");
      end

      // Bounded wait: a waiting requester sees at most N-1 other transfers
      if (out_valid && out_ready) begin
        for (int i = 0; i < N; i++) begin
          if (req_valid[i] && i != 32'(out_index)) begin
            waited[i]++;
            if (waited[i] > N - 1)
              fail($sformatf("requester %0d passed over %0d times", i, waited[i]));
          end
        end
        waited[out_index] = 0;
        serial[out_index]++;
        taken = 32'(out_index);
        last_winner = 32'(out_index);
        stalled_winner = -1;
        transfers++;
      end else if (out_valid) begin
        stalled_winner = 32'(out_index);
      end
    end
  end

endmodule
