// =============================================================================
// tb_opw_spm.sv : Unit testbench of the banked scratchpad
// =============================================================================

module tb_opw_spm;
  import opw_pkg::*;

`ifdef OPW_LAYOUT
  localparam opw_cfg_t Cfg = OpwLayoutCfg;
`else
  localparam opw_cfg_t Cfg = OpwDefaultCfg;
`endif
  localparam int unsigned Ports = NumSpmPorts;
  localparam int unsigned Lines = SpmBanks * Cfg.SpmBankLines;
  localparam int unsigned ReadLatency = 5;
  localparam int unsigned PoolLines = 96;
  localparam int unsigned WatchdogCycles = 400000;
  localparam logic [NumSpmPorts-1:0] WritePorts = NumSpmPorts'(
      (1 << SpmBsortW) | (1 << SpmMerge0W) | (1 << SpmMerge1W) | (1 << SpmPartW) |
      (1 << SpmHjoinW));

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  spm_req_t [Ports-1:0] req;
  logic     [Ports-1:0] req_valid;
  logic     [Ports-1:0] req_ready;
  spm_rsp_t [Ports-1:0] rsp;
  logic     [Ports-1:0] rsp_valid;
  logic                 corrected;
  job_err_t             err;
  logic                 err_valid;
  logic                 err_ready;

  opw_spm #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk),
      .rst_sync_ni(rst_n),
      .req_i      (req),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .rsp_o      (rsp),
      .rsp_valid_o(rsp_valid),
      .corrected_o(corrected),
      .err_o      (err),
      .err_valid_o(err_valid),
      .err_ready_i(err_ready)
  );

  // ===========================================================================
  // Fault injection into the RAM model
  // ===========================================================================

  logic               inject;
  int unsigned        inject_line;
  int unsigned        inject_word;
  logic        [38:0] inject_mask;

  for (genvar b = 0; b < SpmBanks; b++) begin : g_inject_bank
    for (genvar w = 0; w < SpmWords; w++) begin : g_inject_word
      always @(posedge clk) begin
        if (inject && (inject_line % SpmBanks) == b && inject_word == w) begin
          dut.g_bank[b].u_bank.g_word[w].u_ram.g_model.mem_q[inject_line/SpmBanks] <=
              dut.g_bank[b].u_bank.g_word[w].u_ram.g_model.mem_q[inject_line/SpmBanks] ^
              inject_mask;
        end
      end
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  typedef struct {
    beat_t  data;
    logic   known;
    logic   corrected;
    logic   uncorrectable;
    longint due;
  } expect_t;

  beat_t       image                [int unsigned];
  int unsigned fault                [int unsigned];  // 1 single-bit, 2 double-bit
  expect_t     expected             [Ports]                                       [$];
  longint      cycle = 0;
  int          errors = 0;
  int unsigned corrected_reads = 0;
  int unsigned corrected_pulses = 0;
  int unsigned accepted = 0;
  bit          bad_jobs             [int unsigned];
  bit          reported_jobs        [int unsigned];
  logic        check_enable = 1'b1;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("  error at cycle %0d: %s", cycle, text);
  endfunction

  // Transfers seen at the rising edge, used by the drivers half a cycle later
  logic [Ports-1:0] fired = '0;

  always @(posedge clk) fired <= req_valid & req_ready;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("watchdog expired");
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < Ports; p++) expected[p].delete();
      // A reset pipeline that starts low gives its unit no reset edge, so the
      // flops of the unit take their reset value at the first clock edge
      if (cycle != 0 && req_ready != '0) fail("ready asserted in reset");
      if (cycle != 0 && (rsp_valid != '0 || err_valid || corrected)) fail("output valid in reset");
    end else if (check_enable) begin
      // Accepted requests, applied in bank grant order
      for (int p = 0; p < Ports; p++) begin
        if (req_valid[p] && req_ready[p]) begin
          accepted++;
          if (req[p].write) begin
            image[req[p].line] = req[p].wdata;
            fault.delete(req[p].line);
          end else begin
            expect_t e;
            e.known         = image.exists(req[p].line);
            e.data          = e.known ? image[req[p].line] : '0;
            e.corrected     = fault.exists(req[p].line) && fault[req[p].line] == 1;
            e.uncorrectable = fault.exists(req[p].line) && fault[req[p].line] == 2;
            e.due           = cycle + ReadLatency;
            if (e.uncorrectable) bad_jobs[req[p].job] = 1'b1;
            expected[p].push_back(e);
          end
        end
      end

      // Responses in request order at a fixed latency
      for (int p = 0; p < Ports; p++) begin
        if (rsp_valid[p]) begin
          if (expected[p].size() == 0) begin
            fail($sformatf("port %0d: response without request", p));
          end else begin
            expect_t e;
            e = expected[p].pop_front();
            if (e.due != cycle) fail($sformatf("port %0d: latency off by %0d", p, cycle - e.due));
            if (rsp[p].corrected != e.corrected) fail($sformatf("port %0d: corrected flag", p));
            if (rsp[p].uncorrectable != e.uncorrectable) begin
              fail($sformatf("port %0d: uncorrectable flag", p));
            end
            if (e.known && !e.uncorrectable && rsp[p].rdata != e.data) begin
              fail($sformatf("port %0d: read data mismatch", p));
            end
            if (e.corrected) corrected_reads++;
          end
        end
        if (expected[p].size() != 0 && expected[p][0].due < cycle) begin
          fail($sformatf("port %0d: response missing", p));
          void'(expected[p].pop_front());
        end
      end

      if (corrected) corrected_pulses++;
      if (err_valid && err_ready) begin
        if (!bad_jobs.exists(err.job)) fail($sformatf("error reported for job %0d", err.job));
        if (err.code != StatusEccError) fail("error code");
        reported_jobs[err.job] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Port drivers
  // ===========================================================================

  int unsigned pool              [PoolLines];
  int unsigned issue_chance = 60;
  logic        traffic = 1'b0;
  logic        err_random = 1'b1;

  function automatic beat_t random_beat();
    beat_t value;
    for (int i = 0; i < AxiDataWidth / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic int unsigned random_port(logic write);
    int unsigned port;
    do port = $urandom_range(Ports - 1); while (WritePorts[port] != write);
    return port;
  endfunction

  function automatic spm_req_t random_req(int unsigned port);
    spm_req_t r;
    r.write = WritePorts[port];
    r.line  = spm_line_t'(pool[$urandom_range(PoolLines-1)]);
    r.wdata = random_beat();
    r.job   = job_id_t'($urandom);
    return r;
  endfunction

  // Requests change only after a transfer, as the handshake requires
  always @(negedge clk) begin
    err_ready <= err_random ? ($urandom_range(3) != 0) : 1'b1;
    if (!rst_n) begin
      req_valid <= '0;
    end else if (traffic) begin
      for (int p = 0; p < Ports; p++) begin
        if (!req_valid[p] || fired[p]) begin
          req_valid[p] <= ($urandom_range(99) < issue_chance);
          req[p]       <= random_req(p);
        end
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Waits at the negative edge so that the drivers see the change
  task automatic stop_traffic();
    @(negedge clk);
    traffic = 1'b0;
    @(negedge clk);
    while (req_valid != '0) begin
      for (int p = 0; p < Ports; p++) if (fired[p]) req_valid[p] = 1'b0;
      @(negedge clk);
    end
    idle(ReadLatency + 2);
  endtask

  task automatic single_access(int unsigned port, logic write, int unsigned line, beat_t data,
                               job_id_t job);
    @(negedge clk);
    req[port].write = write;
    req[port].line  = spm_line_t'(line);
    req[port].wdata = data;
    req[port].job   = job;
    req_valid[port] = 1'b1;
    do @(posedge clk); while (!req_ready[port]);
    @(negedge clk);
    req_valid[port] = 1'b0;
  endtask

  task automatic fill_pool();
    for (int i = 0; i < PoolLines; i++) begin
      single_access(random_port(1'b1), 1'b1, pool[i], random_beat(), '0);
    end
    idle(ReadLatency + 2);
  endtask

  task automatic drain();
    idle(ReadLatency + 4);
    for (int p = 0; p < Ports; p++) begin
      if (expected[p].size() != 0)
        fail($sformatf("port %0d: %0d reads lost", p, expected[p].size()));
    end
  endtask

  task automatic reset_block(int unsigned cycles);
    rst_n = 1'b0;
    idle(cycles);
    @(negedge clk);
    rst_n = 1'b1;
    // The units leave reset through their reset pipelines
    repeat (opw_pkg::RstPipeStages) @(negedge clk);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  int passed = 0;
  int failed = 0;

  task automatic report(string name, int errors_at_start);
    if (errors == errors_at_start) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_at_start);
    end
  endtask

  task automatic test_spm_random();
    int errors_at_start = errors;
    int unsigned start = accepted;
    fill_pool();
    issue_chance = 70;
    traffic = 1'b1;
    idle(20000);
    stop_traffic();
    drain();
    if (accepted - start < 100000) fail($sformatf("only %0d requests accepted", accepted - start));
    report("test_spm_random", errors_at_start);
  endtask

  task automatic test_spm_order();
    int errors_at_start = errors;
    beat_t value;
    int unsigned line;

    // Write then read of one line by two ports in consecutive cycles
    for (int i = 0; i < 200; i++) begin
      int unsigned writer = random_port(1'b1);
      int unsigned reader = random_port(1'b0);
      line  = pool[$urandom_range(PoolLines-1)];
      value = random_beat();
      fork
        single_access(writer, 1'b1, line, value, '0);
        begin
          @(negedge clk);
          do @(posedge clk); while (!(req_valid[writer] && req_ready[writer]));
          single_access(reader, 1'b0, line, '0, '0);
        end
      join
    end
    idle(ReadLatency + 2);

    // Reads and writes of one line offered together by many ports
    for (int i = 0; i < 300; i++) begin
      line = pool[$urandom_range(7)];
      @(negedge clk);
      for (int p = 0; p < Ports; p++) begin
        if (!req_valid[p] || fired[p]) begin
          req_valid[p] = ($urandom_range(1) == 1);
          req[p].write = WritePorts[p];
          req[p].line  = spm_line_t'(line);
          req[p].wdata = random_beat();
          req[p].job   = '0;
        end
      end
    end
    stop_traffic();

    // One port reads two banks while fifteen ports load the first one
    for (int i = 0; i < 400; i++) begin
      @(negedge clk);
      for (int p = 0; p < Ports; p++) begin
        if (p != SpmMerge0R && (!req_valid[p] || fired[p])) begin
          req_valid[p] = 1'b1;
          req[p].write = WritePorts[p];
          req[p].line  = spm_line_t'(pool[0]);
          req[p].wdata = random_beat();
        end
      end
      if (!req_valid[SpmMerge0R] || fired[SpmMerge0R]) begin
        req_valid[SpmMerge0R] = 1'b1;
        req[SpmMerge0R].write = 1'b0;
        req[SpmMerge0R].line  = spm_line_t'((i % 2 == 0) ? pool[0] : pool[1]);
      end
    end
    stop_traffic();
    drain();
    report("test_spm_order", errors_at_start);
  endtask

  task automatic test_spm_ecc(int unsigned bits, string name);
    int errors_at_start = errors;
    int unsigned lines[$];
    int unsigned reads = 0;
    int unsigned pulses_before = corrected_pulses;
    int unsigned reads_before = corrected_reads;
    bad_jobs.delete();
    reported_jobs.delete();

    for (int i = 0; i < 32; i++) begin
      int unsigned line = pool[i];
      single_access(random_port(1'b1), 1'b1, line, random_beat(), '0);
      lines.push_back(line);
    end
    idle(4);

    // Flip bits of one word, data and check bits alike
    foreach (lines[i]) begin
      int unsigned first = $urandom_range(38);
      int unsigned second = (first + 1 + $urandom_range(37)) % 39;
      @(negedge clk);
      inject_line = lines[i];
      inject_word = $urandom_range(SpmWords - 1);
      inject_mask = 39'(1) << first;
      if (bits == 2) inject_mask |= 39'(1) << second;
      inject = 1'b1;
      @(negedge clk);
      inject = 1'b0;
      fault[lines[i]] = bits;
      // A second single-bit fault in another word of every fourth line
      if (bits == 1 && i % 4 == 0) begin
        inject_word = (inject_word + 1) % SpmWords;
        inject_mask = 39'(1) << $urandom_range(38);
        inject = 1'b1;
        @(negedge clk);
        inject = 1'b0;
      end
    end

    for (int round = 0; round < 3; round++) begin
      foreach (lines[i]) begin
        single_access(random_port(1'b0), 1'b0, lines[i], '0, job_id_t'(i % MaxJobs));
        reads++;
      end
    end
    // Every read port reads a faulty line of its own bank in the same cycle
    for (int round = 0; round < 2; round++) begin
      int unsigned count = 0;
      @(negedge clk);
      for (int p = 0; p < Ports; p++) begin
        if (!WritePorts[p]) begin
          req_valid[p] = 1'b1;
          req[p].write = 1'b0;
          req[p].line  = spm_line_t'(lines[count]);
          req[p].job   = job_id_t'(p);
          count++;
        end
      end
      @(negedge clk);
      while ((fired | WritePorts) != '1) begin
        for (int p = 0; p < Ports; p++) if (fired[p]) req_valid[p] = 1'b0;
        @(negedge clk);
      end
      req_valid = '0;
      reads += count;
    end

    idle(ReadLatency + 40);
    drain();

    if (bits == 1) begin
      if (corrected_reads - reads_before != reads) begin
        fail($sformatf("%0d corrected reads of %0d", corrected_reads - reads_before, reads));
      end
      if (corrected_pulses - pulses_before != reads) begin
        fail($sformatf("%0d corrected pulses for %0d reads", corrected_pulses - pulses_before, reads
             ));
      end
    end else begin
      if (corrected_pulses != pulses_before) fail("corrected pulse on a double-bit error");
      foreach (bad_jobs[j])
      if (!reported_jobs.exists(j)) fail($sformatf("job %0d not reported", j));
    end

    // Rewrite clears the faults
    foreach (lines[i]) single_access(random_port(1'b1), 1'b1, lines[i], random_beat(), '0);
    foreach (lines[i]) single_access(random_port(1'b0), 1'b0, lines[i], '0, '0);
    drain();
    report(name, errors_at_start);
  endtask

  task automatic test_spm_reset_mid();
    int errors_at_start = errors;
    for (int round = 0; round < 4; round++) begin
      fill_pool();
      traffic = 1'b1;
      idle(500 + $urandom_range(500));
      // Lines written just errors_at_start the reset may or may not have landed
      #($urandom_range(9));
      // The drivers stop before the reset, so that none of them issues while
      // the units are still held by their reset pipelines
      traffic = 1'b0;
      reset_block(3 + $urandom_range(5));
      image.delete();
      fault.delete();

      // First cycle after reset: a write and a read of the same line
      fork
        single_access(SpmBsortW, 1'b1, pool[0], random_beat(), '0);
        single_access(SpmMerge0R, 1'b0, pool[1], '0, '0);
      join
      single_access(SpmMerge1R, 1'b0, pool[0], '0, '0);
      drain();
    end
    fill_pool();
    traffic = 1'b1;
    idle(2000);
    stop_traffic();
    drain();
    report("test_spm_reset_mid", errors_at_start);
  endtask

  task automatic test_spm_stream_rate();
    int errors_at_start = errors;
    int unsigned start = accepted;
    int unsigned cycles = 512;
    @(negedge clk);
    for (int i = 0; i < cycles; i++) begin
      logic write = (i < cycles / 2);
      int unsigned port = write ? SpmMerge1W : SpmMerge1R;
      req_valid[SpmMerge1W] = 1'b0;
      req_valid[port]       = 1'b1;
      req[port].write       = write;
      req[port].line        = spm_line_t'(i % (cycles / 2));
      req[port].wdata       = random_beat();
      @(negedge clk);
    end
    req_valid[SpmMerge1R] = 1'b0;
    drain();
    if (accepted - start != cycles)
      fail($sformatf("%0d of %0d accepted", accepted - start, cycles));
    report("test_spm_stream_rate", errors_at_start);
  endtask

  initial begin
    req       = '0;
    req_valid = '0;
    inject    = 1'b0;
    for (int i = 0; i < PoolLines; i++) begin
      pool[i] = (i < 64) ? i * 37 % Lines : $urandom_range(Lines - 1);
    end

    #1 rst_n = 1'b0;
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (opw_pkg::RstPipeStages) @(negedge clk);
    idle(2);

    test_spm_stream_rate();
    test_spm_random();
    test_spm_order();
    test_spm_ecc(1, "test_spm_ecc_single");
    test_spm_ecc(2, "test_spm_ecc_double");
    test_spm_reset_mid();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
