// =============================================================================
// lib_fifo_check.sv : opw_fifo against a queue model
// =============================================================================

module lib_fifo_check #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    parameter string Name = "fifo"
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    output int   errors_o,
    output int   transfers_o,
    output int   full_rate_phases_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned DataWidth = $bits(T);

  T                      in_data;
  logic                  in_valid;
  logic                  in_ready;
  T                      out_data;
  logic                  out_valid;
  logic                  out_ready;
  logic                  flush;
  logic [CountWidth-1:0] count;

  opw_fifo #(
      .T    (T),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_data_i  (in_data),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .out_data_o (out_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .count_o    (count)
  );

  T   model            [$];
  int errors;
  int transfers;
  int cycle;
  int starved;
  int push_percent;
  int pop_percent;
  int stream_pops;
  bit after_reset;
  bit disturbed;
  int phase;
  int previous_phase;
  int full_rate_phases;

  assign errors_o    = errors;
  assign transfers_o = transfers;
  assign full_rate_phases_o = full_rate_phases;

  function automatic T random_data();
    logic [DataWidth-1:0] value;
    for (int i = 0; i < DataWidth; i += 32) begin
      value = (value << 32) | DataWidth'($urandom());
    end
    return T'(value);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("%s: cycle %0d: %s", Name, cycle, what);
  endtask

  initial begin
    errors           = 0;
    transfers        = 0;
    cycle            = 0;
    starved          = 0;
    stream_pops      = 0;
    full_rate_phases = 0;
    previous_phase   = 0;
    disturbed        = 1'b1;
    in_valid         = 1'b0;
    out_ready        = 1'b0;
    flush            = 1'b0;
    in_data          = '0;

    forever begin
      @(negedge clk_i);
      cycle++;

      // Reset: nothing may be offered or accepted
      if (!rst_ni || !run_i) begin
        model.delete();
        in_valid    = 1'b0;
        out_ready   = 1'b0;
        flush       = 1'b0;
        starved     = 0;
        after_reset = !rst_ni;
        disturbed   = 1'b1;
        #1;
        if (!rst_ni && (in_ready || out_valid)) fail("handshake output high in reset");
        continue;
      end

      // Traffic phases: fill, drain, full rate, random. A full-rate phase
      // without reset or flush must move at least 380 entries in 400 cycles.
      phase = (cycle / 400) % 4;
      if (phase == 3 && previous_phase == 2) begin
        if (Depth >= 2 && !disturbed && stream_pops < 380) begin
          fail($sformatf("%0d transfers in a full-rate phase", stream_pops));
        end
        full_rate_phases += !disturbed;
      end
      if (phase != previous_phase) begin
        stream_pops = 0;
        disturbed   = 1'b0;
      end
      previous_phase = phase;

      case (phase)
        0: begin
          push_percent = 90;
          pop_percent  = 20;
        end
        1: begin
          push_percent = 20;
          pop_percent  = 90;
        end
        2: begin
          push_percent = 100;
          pop_percent  = 100;
        end
        default: begin
          push_percent = 50;
          pop_percent  = 50;
        end
      endcase

      // Checks on the registered state. Ready rises on the first edge after
      // reset, so it is still low in the cycle that follows the release.
      if (in_ready !== (!after_reset && model.size() < Depth)) begin
        fail($sformatf("in_ready %0b with %0d held", in_ready, model.size()));
      end
      after_reset = 1'b0;
      if (32'(count) != model.size()) begin
        fail($sformatf("count %0d, model %0d", count, model.size()));
      end
      if (out_valid && (model.size() == 0)) fail("out_valid while empty");
      if (out_valid && (model.size() != 0) && (out_data !== model[0])) begin
        fail("head data differs from model");
      end
      starved = (model.size() != 0 && !out_valid) ? starved + 1 : 0;
      if (starved > 3) fail("entry held but out_valid low for 4 cycles");

      // New stimulus; a pending offer is held until it is taken
      if (!in_valid || in_ready) begin
        in_valid = ($urandom_range(99) < push_percent);
        in_data  = random_data();
      end
      out_ready = ($urandom_range(99) < pop_percent);
      flush     = ((cycle % 997) == 500);
      disturbed |= flush;

      #1;
      if (flush) begin
        model.delete();
        continue;
      end
      if (out_valid && out_ready) begin
        void'(model.pop_front());
        transfers++;
        if (phase == 2) stream_pops++;
      end
      if (in_valid && in_ready) model.push_back(in_data);
    end
  end

endmodule
