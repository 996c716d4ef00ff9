// =============================================================================
// opw_csr_tb.sv : Self-checking testbench of the register slave
// =============================================================================

module opw_csr_tb;

  import opw_pkg::*;

  localparam opw_cfg_t Cfg = OpwDefaultCfg;
  localparam int unsigned QueueWords = 12;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic        [AxilAddrWidth-1:0] awaddr;
  logic                            awvalid;
  logic                            awready;
  logic        [AxilDataWidth-1:0] wdata;
  logic        [AxilStrbWidth-1:0] wstrb;
  logic                            wvalid;
  logic                            wready;
  logic        [              1:0] bresp;
  logic                            bvalid;
  logic                            bready;
  logic        [AxilAddrWidth-1:0] araddr;
  logic                            arvalid;
  logic                            arready;
  logic        [AxilDataWidth-1:0] rdata;
  logic        [              1:0] rresp;
  logic                            rvalid;
  logic                            rready;
  doorbell_t                       doorbell;
  logic                            doorbell_valid;
  logic                            doorbell_ready;
  qreg_req_t                       qreg_req;
  logic                            qreg_req_valid;
  logic                            qreg_req_ready;
  qreg_rsp_t                       qreg_rsp;
  logic                            qreg_rsp_valid;
  logic                            enable;
  logic        [             31:0] backoff;
  logic        [             31:0] poll_interval;
  err_event_t                      err_event;
  logic                            err_event_valid;
  logic                            err_event_ready;
  logic                            ecc_corrected;
  logic                            ecc_uncorrectable;
  perf_event_t                     perf;
  logic                            busy;
  logic                            irq;

  opw_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  opw_csr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_sync_ni        (rst_sync_n),
      .s_axil_awaddr      (awaddr),
      .s_axil_awvalid     (awvalid),
      .s_axil_awready     (awready),
      .s_axil_wdata       (wdata),
      .s_axil_wstrb       (wstrb),
      .s_axil_wvalid      (wvalid),
      .s_axil_wready      (wready),
      .s_axil_bresp       (bresp),
      .s_axil_bvalid      (bvalid),
      .s_axil_bready      (bready),
      .s_axil_araddr      (araddr),
      .s_axil_arvalid     (arvalid),
      .s_axil_arready     (arready),
      .s_axil_rdata       (rdata),
      .s_axil_rresp       (rresp),
      .s_axil_rvalid      (rvalid),
      .s_axil_rready      (rready),
      .doorbell_o         (doorbell),
      .doorbell_valid_o   (doorbell_valid),
      .doorbell_ready_i   (doorbell_ready),
      .qreg_req_o         (qreg_req),
      .qreg_req_valid_o   (qreg_req_valid),
      .qreg_req_ready_i   (qreg_req_ready),
      .qreg_rsp_i         (qreg_rsp),
      .qreg_rsp_valid_i   (qreg_rsp_valid),
      .enable_o           (enable),
      .backoff_o          (backoff),
      .poll_interval_o    (poll_interval),
      .err_event_i        (err_event),
      .err_event_valid_i  (err_event_valid),
      .err_event_ready_o  (err_event_ready),
      .ecc_corrected_i    (ecc_corrected),
      .ecc_uncorrectable_i(ecc_uncorrectable),
      .perf_i             (perf),
      .busy_i             (busy),
      .irq_o              (irq)
  );

  // ===========================================================================
  // Error reporting
  // ===========================================================================

  int errors;
  int checks;

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("cycle %0d: %s", cycle, what);
    end
  endtask

  // ===========================================================================
  // Queue register and doorbell models of opw_cmdq
  // ===========================================================================

  // Writes of SIZE_LOG2 outside 1..16 are refused, as opw_cmdq does while a
  // queue is disabled; every other word takes the value
  logic      [31:0] queue_mem     [MaxQueues] [QueueWords];
  qreg_req_t        qreg_pending  [        $];
  doorbell_t        doorbells_seen[        $];
  int               doorbell_cycle[        $];
  int               qreg_requests;
  int               qreg_delay;

  function automatic bit refused(qreg_req_t request);
    return request.write && request.word == 4'd2 && (request.wdata < 1 || request.wdata > 16);
  endfunction

  initial begin
    qreg_req_ready = 1'b0;
    qreg_rsp_valid = 1'b0;
    qreg_rsp       = '0;
    doorbell_ready = 1'b0;
    qreg_requests  = 0;
    forever begin
      @(negedge clk);
      qreg_rsp_valid = 1'b0;
      if (!rst_sync_n) begin
        qreg_pending.delete();
        qreg_req_ready = 1'b0;
        doorbell_ready = 1'b0;
        foreach (queue_mem[q, w]) queue_mem[q][w] = '0;
        continue;
      end

      // Response to the oldest accepted request after a random delay
      if (qreg_pending.size() != 0 && $urandom_range(2) == 0) begin
        qreg_req_t request;
        request = qreg_pending.pop_front();
        qreg_rsp_valid = 1'b1;
        qreg_rsp.error = refused(request);
        qreg_rsp.rdata = request.write ? 32'd0 : queue_mem[request.queue_id][request.word];
        if (request.write && !qreg_rsp.error) begin
          queue_mem[request.queue_id][request.word] = request.wdata;
        end
      end

      qreg_req_ready = ($urandom_range(3) != 0);
      doorbell_ready = ($urandom_range(3) != 0);
    end
  end

  always @(posedge clk) begin
    if (rst_sync_n && qreg_req_valid && qreg_req_ready) begin
      qreg_pending.push_back(qreg_req);
      qreg_requests++;
    end
    if (rst_sync_n && doorbell_valid && doorbell_ready) begin
      doorbells_seen.push_back(doorbell);
      doorbell_cycle.push_back(cycle);
    end
  end

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================

  int aw_cycle;
  int w_cycle;

  // order: 0 AW first, 1 W first, 2 together
  task automatic axil_write(logic [15:0] addr, logic [31:0] data, int order,
                            output logic [1:0] resp);
    fork
      begin
        if (order == 1) repeat ($urandom_range(1, 4)) @(negedge clk);
        awaddr  = addr;
        awvalid = 1'b1;
        do @(posedge clk); while (!awready);
        aw_cycle = cycle;
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = 'x;
      end
      begin
        if (order == 0) repeat ($urandom_range(1, 4)) @(negedge clk);
        wdata  = data;
        wstrb  = 4'($urandom());
        wvalid = 1'b1;
        do @(posedge clk); while (!wready);
        w_cycle = cycle;
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = 'x;
      end
    join
    repeat ($urandom_range(0, 2)) @(negedge clk);
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axil_read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    araddr  = addr;
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 'x;
    repeat ($urandom_range(0, 2)) @(negedge clk);
    rready = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_read(logic [15:0] addr, logic [31:0] value, logic [1:0] resp_expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    check(resp == resp_expected && data == value, $sformatf(
          "read %04h: %08h resp %0d, expected %08h resp %0d", addr, data, resp, value, resp_expected
          ));
  endtask

  task automatic expect_write(logic [15:0] addr, logic [31:0] value, logic [1:0] resp_expected);
    logic [1:0] resp;
    axil_write(addr, value, $urandom_range(2), resp);
    check(resp == resp_expected, $sformatf(
          "write %04h: resp %0d, expected %0d", addr, resp, resp_expected));
  endtask

  // ===========================================================================
  // Event drivers
  // ===========================================================================

  int         ecc_corrected_sent;
  int         perf_sent          [4];
  err_event_t log_sent           [$];

  task automatic pulse_events(int count);
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      ecc_corrected     = ($urandom_range(1) == 0);
      ecc_uncorrectable = 1'b0;
      perf              = perf_event_t'($urandom());
      @(negedge clk);
      ecc_corrected_sent += ecc_corrected;
      perf_sent[0] += perf.launched;
      perf_sent[1] += perf.retired;
      perf_sent[2] += perf.rd_beat;
      perf_sent[3] += perf.wr_beat;
      ecc_corrected = 1'b0;
      perf          = '0;
    end
  endtask

  task automatic send_error(err_event_t event_value);
    @(negedge clk);
    err_event       = event_value;
    err_event_valid = 1'b1;
    do @(posedge clk); while (!err_event_ready);
    @(negedge clk);
    err_event_valid = 1'b0;
  endtask

  function automatic err_event_t random_error();
    err_event_t value;
    value.queue_id     = 6'($urandom());
    value.packet_index = $urandom();
    value.code         = status_e'($urandom_range(2, 10));
    value.addr         = {$urandom(), $urandom()};
    return value;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;

  task automatic test_reset_values();
    expect_read(16'h0000, 32'h4F50_5701, Okay);
    expect_read(16'h0004, 32'h0, Okay);
    expect_read(16'h0008, 32'h0, Okay);
    expect_read(16'h000C, 32'h0080_1040, Okay);
    expect_read(16'h0010, 32'h0, Okay);
    expect_read(16'h0014, 32'h0, Okay);
    expect_read(16'h0018, 32'd64, Okay);
    expect_read(16'h001C, 32'd256, Okay);
    for (logic [15:0] a = 16'h0020; a <= 16'h0030; a += 4) expect_read(a, 32'h0, Okay);
    expect_read(16'h0034, 32'h0, Okay);
    expect_read(16'h0040, 32'h0, Okay);
    expect_read(16'h0044, 32'h0, Okay);
    check(!irq && !enable && backoff == 64 && poll_interval == 256, "reset outputs");
  endtask

  task automatic test_global_rw();
    logic [31:0] value;
    value = $urandom();
    expect_write(16'h0018, value, Okay);
    expect_read(16'h0018, value, Okay);
    check(backoff == value, "backoff_o follows FETCH_BACKOFF");
    value = $urandom();
    expect_write(16'h001C, value, Okay);
    expect_read(16'h001C, value, Okay);
    check(poll_interval == value, "poll_interval_o follows SIGNAL_POLL");
    expect_write(16'h0004, 32'hFFFF_FFFF, Okay);
    expect_read(16'h0004, 32'h1, Okay);
    check(enable, "enable_o set");
    expect_write(16'h0004, 32'h0, Okay);
    check(!enable, "enable_o cleared");
    expect_write(16'h0014, 32'hFFFF_FFFF, Okay);
    expect_read(16'h0014, 32'hF, Okay);
    expect_write(16'h0014, 32'h0, Okay);

    // Read-only words ignore writes
    expect_write(16'h0000, 32'h1234_5678, Okay);
    expect_read(16'h0000, 32'h4F50_5701, Okay);
    expect_write(16'h000C, 32'h0, Okay);
    expect_read(16'h000C, 32'h0080_1040, Okay);

    // Address bits [1:0] are ignored
    expect_read(16'h0003, 32'h4F50_5701, Okay);

    // Busy follows busy_i
    busy = 1'b1;
    expect_read(16'h0008, 32'h1, Okay);
    busy = 1'b0;
    expect_read(16'h0008, 32'h0, Okay);
  endtask

  // Unlisted global offsets, queue words 12-15, doorbell page offsets other than 0
  task automatic test_unmapped();
    logic [15:0] list[$] = '{
        16'h0038,
        16'h003C,
        16'h0048,
        16'h007C,
        16'h009C,
        16'h0FFC,
        16'h1030,
        16'h103C,
        16'h1FF0,
        16'h8004,
        16'h80FC,
        16'hBF04,
        16'hC000,
        16'hFFFC,
        16'h2000,
        16'h7FFC
    };
    int requests_before;
    int doorbells_before;
    requests_before  = qreg_requests;
    doorbells_before = doorbells_seen.size();
    foreach (list[i]) begin
      expect_read(list[i], 32'h0, Slverr);
      expect_write(list[i], $urandom(), Slverr);
    end
    repeat (4) @(negedge clk);
    check(qreg_requests == requests_before, "unmapped access reached opw_cmdq");
    check(doorbells_seen.size() == doorbells_before, "unmapped write rang a doorbell");
  endtask

  task automatic test_queue_words(int count);
    int          q;
    int          w;
    logic [31:0] value;
    logic [31:0] expected[MaxQueues][QueueWords];
    foreach (expected[i, j]) expected[i][j] = '0;
    for (int n = 0; n < count; n++) begin
      q = $urandom_range(MaxQueues - 1);
      w = $urandom_range(QueueWords - 1);
      value = (w == 2) ? $urandom_range(20) : $urandom();
      if ($urandom_range(1)) begin
        bit refuse = (w == 2) && (value < 1 || value > 16);
        expect_write(16'h1000 + 16'(64 * q + 4 * w), value, refuse ? Slverr : Okay);
        if (!refuse) expected[q][w] = value;
      end else begin
        expect_read(16'h1000 + 16'(64 * q + 4 * w), expected[q][w], Okay);
      end
    end
    // Doorbell page reads return WR_INDEX (word 8)
    for (int n = 0; n < 8; n++) begin
      q = $urandom_range(MaxQueues - 1);
      expect_read(16'h8000 + 16'(256 * q), expected[q][8], Okay);
    end
  endtask

  task automatic test_doorbells(int count);
    int               q;
    logic      [31:0] value;
    int               handshake;
    doorbell_t        seen;
    int               seen_cycle;
    for (int n = 0; n < count; n++) begin
      q = $urandom_range(MaxQueues - 1);
      value = $urandom();
      expect_write(16'h8000 + 16'(256 * q), value, Okay);
      handshake = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
      check(doorbells_seen.size() == 1, "one doorbell per doorbell write, before the B response");
      if (doorbells_seen.size() != 0) begin
        seen = doorbells_seen.pop_front();
        seen_cycle = doorbell_cycle.pop_front();
        check(32'(seen.queue_id) == q && seen.index == value, "doorbell queue or index");
      end
    end
  endtask

  // Time from the later of the AW and W handshakes to doorbell_valid_o
  task automatic test_doorbell_latency(int count);
    int handshake;
    int valid_at;
    int worst;
    worst = 0;
    for (int n = 0; n < count; n++) begin
      fork
        begin
          logic [1:0] resp;
          axil_write(16'h8000 + 16'(256 * $urandom_range(63)), $urandom(), $urandom_range(2), resp);
        end
        begin
          do @(posedge clk); while (!doorbell_valid);
          valid_at = cycle;
        end
      join
      handshake = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
      if (valid_at - handshake > worst) worst = valid_at - handshake;
      void'(doorbells_seen.pop_front());
      void'(doorbell_cycle.pop_front());
    end
    $display("doorbell: worst %0d cycles from handshake to doorbell_valid_o", worst);
    check(worst <= 3, $sformatf("doorbell took %0d cycles", worst));
  endtask

  task automatic test_error_log();
    err_event_t head;
    logic [31:0] data;
    logic [1:0] resp;

    expect_write(16'h0014, 32'h3, Okay);
    for (int n = 0; n < Cfg.ErrLogDepth + 3; n++) begin
      err_event_t value = random_error();
      send_error(value);
      if (n < Cfg.ErrLogDepth) log_sent.push_back(value);
    end
    repeat (2) @(negedge clk);
    expect_read(16'h0020, 32'h8000_0000 | Cfg.ErrLogDepth, Okay);
    expect_read(16'h0010, 32'h3, Okay);
    check(irq, "irq_o with ERRLOG enabled");

    // Pop in order; the first pop clears OVERFLOW
    for (int n = 0; n < Cfg.ErrLogDepth; n++) begin
      head = log_sent.pop_front();
      expect_read(16'h0024, {head.code, 10'd0, head.queue_id}, Okay);
      expect_read(16'h0028, head.packet_index, Okay);
      expect_read(16'h002C, head.addr[31:0], Okay);
      expect_read(16'h0030, head.addr[63:32], Okay);
      expect_write(16'h0034, $urandom(), Okay);
      expect_read(16'h0020, Cfg.ErrLogDepth - n - 1, Okay);
    end
    expect_read(16'h0024, 32'h0, Okay);
    expect_write(16'h0034, 32'h0, Okay);
    expect_read(16'h0020, 32'h0, Okay);

    // W1C clears only the written bits
    expect_write(16'h0010, 32'h2, Okay);
    expect_read(16'h0010, 32'h1, Okay);
    check(irq, "irq_o while ERRLOG is still set");
    expect_write(16'h0010, 32'hF, Okay);
    expect_read(16'h0010, 32'h0, Okay);
    check(!irq, "irq_o low after clear");
    expect_write(16'h0014, 32'h0, Okay);
  endtask

  task automatic test_counters();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] cycles_hi;
    int          start;
    int          doorbells;

    expect_write(16'h0040, 32'h0, Okay);
    expect_write(16'h0080, 32'h0, Okay);
    start = cycle;
    ecc_corrected_sent = 0;
    foreach (perf_sent[i]) perf_sent[i] = 0;
    pulse_events(200);
    expect_read(16'h0040, ecc_corrected_sent, Okay);
    expect_read(16'h0084, perf_sent[0], Okay);
    expect_read(16'h0088, perf_sent[1], Okay);
    expect_read(16'h008C, perf_sent[2], Okay);
    expect_read(16'h0090, perf_sent[3], Okay);
    expect_read(16'h0010, 32'h4, Okay);

    // Cycle count lies between the clear and the read
    axil_read(16'h0094, data, resp);
    check(resp == Okay && data > 32'(cycle - start - 10) && data <= 32'(cycle - start + 2),
          $sformatf("PERF_CYCLES_LO %0d after %0d cycles", data, cycle - start));
    expect_read(16'h0098, 32'h0, Okay);

    // Doorbells count at the handshake, then any perf write clears all
    expect_write(16'h0080, 32'h0, Okay);
    doorbells = $urandom_range(3, 8);
    test_doorbells(doorbells);
    expect_read(16'h0080, doorbells, Okay);
    expect_write(16'h0090, 32'h0, Okay);
    expect_read(16'h0080, 32'h0, Okay);

    // Uncorrectable count and W1C of its cause
    ecc_uncorrectable = 1'b1;
    @(negedge clk);
    ecc_uncorrectable = 1'b0;
    expect_read(16'h0044, 32'h1, Okay);
    expect_read(16'h0010, 32'hC, Okay);
    expect_write(16'h0044, 32'h0, Okay);
    expect_read(16'h0044, 32'h0, Okay);
    expect_write(16'h0010, 32'hC, Okay);
  endtask

  // A write and a read on queue words at once share the opw_cmdq port
  task automatic test_concurrent(int count);
    for (int n = 0; n < count; n++) begin
      int q = $urandom_range(MaxQueues - 1);
      logic [31:0] value = $urandom();
      logic [31:0] old_value = queue_mem[q][0];
      fork
        expect_write(16'h1000 + 16'(64 * q), value, Okay);
        begin
          logic [31:0] data;
          logic [ 1:0] resp;
          axil_read(16'h1000 + 16'(64 * q), data, resp);
          check(resp == Okay && (data == value || data == old_value),
                "concurrent read returned neither the old nor the new value");
        end
      join
    end
  endtask

  // Reset in the middle of a write, then an access in the first cycle after
  // the release: accepted on the third to eighth edge after it
  task automatic test_reset_and_first_access();
    int release_cycle;
    int accept_cycle;
    fork
      begin
        logic [1:0] resp;
        axil_write(16'h0018, 32'h55, 2, resp);
      end
      begin
        repeat (1) @(posedge clk);
        #2 rst_n = 1'b0;
      end
    join_any
    disable fork;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    #1;
    check(!awready && !wready && !arready && !bvalid && !rvalid, "AXI4-Lite outputs low in reset");
    repeat (3) @(negedge clk);
    check(!awready && !wready && !arready && !bvalid && !rvalid && !irq,
          "AXI4-Lite outputs low in reset");
    rst_n = 1'b1;
    release_cycle = cycle;
    araddr = 16'h0018;
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    accept_cycle = cycle;
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    do @(posedge clk); while (!rvalid);
    check(rdata == 32'd64 && rresp == Okay, "first read after reset");
    @(negedge clk);
    rready = 1'b0;
    $display("reset: first access accepted %0d edges after release", accept_cycle - release_cycle);
    check(accept_cycle - release_cycle >= 3 && accept_cycle - release_cycle <= 8,
          "first access outside the third to eighth edge");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    errors             = 0;
    checks             = 0;
    cycle              = 0;
    rst_n              = 1'b0;
    awvalid            = 1'b0;
    wvalid             = 1'b0;
    bready             = 1'b0;
    arvalid            = 1'b0;
    rready             = 1'b0;
    awaddr             = '0;
    araddr             = '0;
    wdata              = '0;
    wstrb              = '0;
    err_event          = '0;
    err_event_valid    = 1'b0;
    ecc_corrected      = 1'b0;
    ecc_uncorrectable  = 1'b0;
    perf               = '0;
    busy               = 1'b0;
    ecc_corrected_sent = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    test_reset_values();
    test_global_rw();
    test_unmapped();
    test_queue_words(800);
    test_doorbells(50);
    test_doorbell_latency(50);
    test_error_log();
    test_counters();
    test_concurrent(50);
    test_reset_and_first_access();
    test_reset_values();
    test_queue_words(50);

    if (errors == 0 && checks > 1000) begin
      $display("PASS opw_csr_tb: %0d checks in %0d cycles", checks, cycle);
    end else begin
      $display("FAIL opw_csr_tb: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #5ms;
    $display("FAIL opw_csr_tb: time-out");
    $finish;
  end

  // A handshake that never completes would run on to the 5 ms time-out, far
  // past the wall-clock limit of a mutant row, so a stuck access fails here.
  localparam int WatchdogCycles = 100000;

  always @(posedge clk) begin
    if (cycle == WatchdogCycles) begin
      $display("FAIL opw_csr_tb: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

endmodule
