// =============================================================================
// tb_hjoin.sv : opw_hjoin unit testbench
// =============================================================================

module tb_hjoin;

  import opw_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  hjoin_cmd_t cmd;
  logic cmd_valid;
  logic cmd_ready;
  engine_done_t done;
  logic done_valid;
  slot_beat_t rec;
  logic rec_valid;
  logic rec_ready;
  slot_beat_t stream;
  logic stream_valid;
  logic stream_ready;
  spm_req_t spm_wr_req;
  logic spm_wr_valid;
  logic spm_wr_ready;
  spm_req_t [7:0] spm_rd_req;
  logic [7:0] spm_rd_valid;
  logic [7:0] spm_rd_ready;
  spm_rsp_t [7:0] spm_rd_rsp;
  logic [7:0] spm_rd_rsp_valid;
  rd_bulk_req_t chain_rd_req;
  logic chain_rd_req_valid;
  logic chain_rd_req_ready;
  rd_bulk_rsp_t chain_rd_rsp;
  logic chain_rd_rsp_valid;
  logic chain_rd_rsp_ready;
  wr_ctrl_req_t chain_wr_req;
  logic chain_wr_req_valid;
  logic chain_wr_req_ready;
  wr_ctrl_rsp_t chain_wr_rsp;
  logic chain_wr_rsp_valid;
  logic chain_wr_rsp_ready;
  job_mask_t job_kill;

  opw_hjoin #(
      .Cfg(OpwDefaultCfg)
  ) dut (
      .clk_i               (clk),
      .rst_sync_ni         (rst_n),
      .cmd_i               (cmd),
      .cmd_valid_i         (cmd_valid),
      .cmd_ready_o         (cmd_ready),
      .done_o              (done),
      .done_valid_o        (done_valid),
      .rec_i               (rec),
      .rec_valid_i         (rec_valid),
      .rec_ready_o         (rec_ready),
      .stream_o            (stream),
      .stream_valid_o      (stream_valid),
      .stream_ready_i      (stream_ready),
      .spm_wr_req_o        (spm_wr_req),
      .spm_wr_req_valid_o  (spm_wr_valid),
      .spm_wr_req_ready_i  (spm_wr_ready),
      .spm_rd_req_o        (spm_rd_req),
      .spm_rd_req_valid_o  (spm_rd_valid),
      .spm_rd_req_ready_i  (spm_rd_ready),
      .spm_rd_rsp_i        (spm_rd_rsp),
      .spm_rd_rsp_valid_i  (spm_rd_rsp_valid),
      .chain_rd_req_o      (chain_rd_req),
      .chain_rd_req_valid_o(chain_rd_req_valid),
      .chain_rd_req_ready_i(chain_rd_req_ready),
      .chain_rd_rsp_i      (chain_rd_rsp),
      .chain_rd_rsp_valid_i(chain_rd_rsp_valid),
      .chain_rd_rsp_ready_o(chain_rd_rsp_ready),
      .chain_wr_req_o      (chain_wr_req),
      .chain_wr_req_valid_o(chain_wr_req_valid),
      .chain_wr_req_ready_i(chain_wr_req_ready),
      .chain_wr_rsp_i      (chain_wr_rsp),
      .chain_wr_rsp_valid_i(chain_wr_rsp_valid),
      .chain_wr_rsp_ready_o(chain_wr_rsp_ready),
      .job_kill_next_i     (job_kill)
  );

  // ===========================================================================
  // Knobs
  // ===========================================================================

  int unsigned bank_stall_pct = 0;  // bank busy with another engine
  int unsigned wr_stall_pct = 0;
  int unsigned out_stall_pct = 0;
  int unsigned in_gap_pct = 0;
  int unsigned mem_stall_pct = 0;
  int unsigned mem_latency = 40;
  bit full_beats = 0;  // four lanes in every input beat
  int unsigned pass_count = 0;
  int unsigned failures = 0;
  int unsigned passes = 0;

  // ===========================================================================
  // Scratchpad model
  // ===========================================================================

  // Banks grant one access a cycle round-robin, reads return five cycles
  // after acceptance, and the line is read when the request is accepted.
  localparam int unsigned SpmLatency = 5;
  localparam int unsigned ModelPorts = 9;  // write port, then eight reads

  beat_t spm_mem[int unsigned];
  bit spm_bad[int unsigned];
  int unsigned bank_last[SpmBanks];
  logic [ModelPorts-1:0] model_ready;
  spm_rsp_t rsp_pipe[8][SpmLatency];
  logic rsp_pipe_valid[8][SpmLatency];
  logic [SpmBanks-1:0] bank_busy;

  function automatic logic port_valid(int p);
    return p == 0 ? spm_wr_valid : spm_rd_valid[p-1];
  endfunction

  function automatic spm_line_t port_line(int p);
    return p == 0 ? spm_wr_req.line : spm_rd_req[p-1].line;
  endfunction

  always_comb begin
    model_ready = '0;
    for (int b = 0; b < SpmBanks; b++) begin
      bit granted;
      granted = 0;
      if (!bank_busy[b] && rst_n) begin
        for (int k = 1; k <= ModelPorts; k++) begin
          int p;
          p = (bank_last[b] + k) % ModelPorts;
          if (!granted && port_valid(p) && port_line(p) [3:0] == 4'(b)) begin
            model_ready[p] = 1'b1;
            granted = 1;
          end
        end
      end
    end
  end

  assign spm_wr_ready = model_ready[0];
  assign spm_rd_ready = model_ready[8:1];

  function automatic beat_t spm_read(int unsigned line);
    if (spm_mem.exists(line)) return spm_mem[line];
    return {16{$urandom}};
  endfunction

  always_ff @(posedge clk) begin
    for (int b = 0; b < SpmBanks; b++) bank_busy[b] <= ($urandom % 100) < bank_stall_pct;
    for (int p = 0; p < ModelPorts; p++) begin
      if (port_valid(p) && model_ready[p]) bank_last[port_line(p) [3:0]] <= p;
    end
    if (spm_wr_valid && spm_wr_ready) begin
      spm_mem[spm_wr_req.line] = spm_wr_req.wdata;
      if (!spm_wr_req.write) $error("write port request without write");
    end
    for (int r = 0; r < 8; r++) begin
      for (int s = SpmLatency - 1; s > 0; s--) begin
        rsp_pipe[r][s] <= rsp_pipe[r][s-1];
        rsp_pipe_valid[r][s] <= rsp_pipe_valid[r][s-1];
      end
      rsp_pipe_valid[r][0] <= spm_rd_valid[r] && spm_rd_ready[r];
      rsp_pipe[r][0] <= '{
          rdata: spm_read(spm_rd_req[r].line),
          corrected: 1'b0,
          uncorrectable: spm_bad.exists(spm_rd_req[r].line)
      };
      if (spm_rd_valid[r] && spm_rd_ready[r] && spm_rd_req[r].write) $error("read port write");
    end
    if (!rst_n) begin
      for (int r = 0; r < 8; r++) for (int s = 0; s < SpmLatency; s++) rsp_pipe_valid[r][s] <= 1'b0;
    end
  end

  always_comb begin
    for (int r = 0; r < 8; r++) begin
      spm_rd_rsp[r]       = rsp_pipe[r][SpmLatency-1];
      spm_rd_rsp_valid[r] = rsp_pipe_valid[r][SpmLatency-1];
    end
  end

  // ===========================================================================
  // Chain memory model
  // ===========================================================================

  beat_t chain_mem[longint unsigned];
  bit chain_bad[longint unsigned];
  bit chain_written[longint unsigned];
  typedef struct {
    longint unsigned due;
    rd_bulk_rsp_t rsp;
  } rd_pending_t;
  typedef struct {
    longint unsigned due;
    wr_ctrl_rsp_t rsp;
  } wr_pending_t;
  rd_pending_t rd_queue[$];
  wr_pending_t wr_queue[$];
  longint unsigned cycle = 0;
  int unsigned chain_writes = 0;
  int unsigned chain_reads = 0;
  int unsigned chain_requests = 0;
  int unsigned scan_chain_reads = 0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  always_ff @(posedge clk) begin
    chain_rd_req_ready <= ($urandom % 100) >= mem_stall_pct;
    // opw_wr holds at most four chain writes without a response
    chain_wr_req_ready <= ($urandom % 100) >= mem_stall_pct && wr_queue.size() < 3;
    // One response a beat, in address order, as opw_rd returns a request
    if (chain_rd_req_valid && chain_rd_req_ready) begin
      rd_pending_t item;
      longint unsigned addr;
      item.due = cycle + mem_latency + $urandom % 20;
      if (rd_queue.size() != 0 && rd_queue[$].due > item.due) item.due = rd_queue[$].due;
      if (chain_rd_req.beats == 16'd0 || chain_rd_req.beats > 16'd16) begin
        $error("chain read of %0d beats", chain_rd_req.beats);
      end
      for (int unsigned b = 0; b < chain_rd_req.beats; b++) begin
        addr = chain_rd_req.addr + 64'(b) * 64;
        item.rsp.data = chain_mem.exists(addr) ? chain_mem[addr] : '1;
        item.rsp.job = chain_rd_req.job;
        item.rsp.last = b + 1 == chain_rd_req.beats;
        item.rsp.error = chain_bad.exists(addr);
        rd_queue.push_back(item);
      end
      chain_reads += chain_rd_req.beats;
      chain_requests++;
      if (cmd.phase == HjoinUnmatched) scan_chain_reads += chain_rd_req.beats;
    end
    if (chain_wr_req_valid && chain_wr_req_ready) begin
      wr_pending_t item;
      item.due = cycle + mem_latency + $urandom % 20;
      if (wr_queue.size() != 0 && wr_queue[$].due > item.due) item.due = wr_queue[$].due;
      item.rsp = '{tag: chain_wr_req.tag, error: 1'b0};
      chain_mem[chain_wr_req.addr] = chain_wr_req.data;
      chain_written[chain_wr_req.addr] = 1'b1;
      if (!chain_wr_req.job_write || chain_wr_req.strb != '1) $error("chain write fields");
      wr_queue.push_back(item);
      chain_writes++;
    end
    // Beats of a killed job are dropped, as opw_rd drops them
    if (chain_rd_rsp_valid && chain_rd_rsp_ready || rd_dead) void'(rd_queue.pop_front());
    if (chain_wr_rsp_valid && chain_wr_rsp_ready) void'(wr_queue.pop_front());
    if (!rst_n) begin
      rd_queue.delete();
      wr_queue.delete();
    end
  end

  logic rd_dead;

  always_comb begin
    rd_dead = rd_queue.size() != 0 && rd_queue[0].due <= cycle && job_kill[rd_queue[0].rsp.job];
    chain_rd_rsp_valid = rd_queue.size() != 0 && rd_queue[0].due <= cycle && !rd_dead;
    chain_rd_rsp = rd_queue.size() != 0 ? rd_queue[0].rsp : '0;
    chain_wr_rsp_valid = wr_queue.size() != 0 && wr_queue[0].due <= cycle;
    chain_wr_rsp = wr_queue.size() != 0 ? wr_queue[0].rsp : '0;
  end

  // ===========================================================================
  // Probe cycle accounting
  // ===========================================================================

  // Each cycle of a short-key probe pass is put in one class, seen from the
  // emit side first and from the dispatch side when the window is empty
  typedef enum int {
    CycleLoad,
    CycleWalk,
    CycleOutput,
    CycleBeat,
    CycleBucketWait,
    CycleNoInput,
    CycleWindowFull,
    CycleRequestFull,
    CycleNoCredit,
    CycleOther,
    CycleClasses
  } probe_cycle_e;

  longint unsigned probe_class[CycleClasses];
  longint unsigned probe_refusals;
  longint unsigned probe_walks;
  longint unsigned probe_walk_cycles;

  function automatic void clear_probe_counts();
    foreach (probe_class[c]) probe_class[c] = 0;
    probe_refusals = 0;
    probe_walks = 0;
    probe_walk_cycles = 0;
  endfunction

  logic [7:0] port_request_room;
  logic [7:0] port_credit;

  for (genvar h = 0; h < 2; h++) begin : g_port_state
    for (genvar p = 0; p < 4; p++) begin : g_port
      assign port_request_room[4*h+p] = dut.u_probe.g_ports[h].u_ports.g_port[p].u_port.req_ready;
      assign port_credit[4*h+p] = dut.u_probe.g_ports[h].u_ports.g_port[p].u_port.credit_q != 0;
    end
  end

  function automatic probe_cycle_e dispatch_class();
    logic [7:0] push;
    logic [7:0] request_room;
    logic [7:0] credit;
    push = dut.u_probe.u_read.group_new.push;
    request_room = port_request_room;
    credit = port_credit;
    if (!dut.u_probe.u_read.in_valid_i[0]) return CycleNoInput;
    if (!dut.u_probe.u_read.group_ready) return CycleWindowFull;
    if ((push & ~request_room) != 0) return CycleRequestFull;
    if ((push & ~credit) != 0) return CycleNoCredit;
    return CycleOther;
  endfunction

  always_ff @(posedge clk) begin
    if (dut.u_probe.running_q && !dut.u_probe.long_i) begin
      probe_cycle_e c;
      if (dut.u_probe.u_emit.u_pick.load) c = CycleLoad;
      else if (dut.u_probe.u_emit.u_pick.walk_active_q || dut.u_probe.u_emit.u_pick.walk_busy_i)
        c = CycleWalk;
      else if (dut.u_probe.u_emit.u_pick.items_q != 0 && !dut.u_probe.u_emit.u_pick.emit_free)
        c = CycleOutput;
      else if (dut.u_probe.u_emit.u_pick.items_q != 0 && !dut.u_probe.u_emit.u_pick.items_done)
        c = CycleBeat;
      else if (dut.u_probe.head_valid) c = CycleBucketWait;
      else c = dispatch_class();
      probe_class[c]++;
      probe_refusals += $countones(spm_rd_valid & ~spm_rd_ready);
      if (dut.u_probe.u_emit.u_pick.walk_start) probe_walks++;
      if (dut.u_probe.u_emit.u_pick.walk_active_q) probe_walk_cycles++;
    end
  end

  function automatic void show_probe_counts(string name);
    $display("PERF %s probe cycles: %0d load, %0d walk, %0d output back-pressure, %0d beat full",
             name, probe_class[CycleLoad], probe_class[CycleWalk], probe_class[CycleOutput],
             probe_class[CycleBeat]);
    $display("PERF %s probe cycles: %0d bucket wait, %0d no input, %0d window full",
             name, probe_class[CycleBucketWait], probe_class[CycleNoInput],
             probe_class[CycleWindowFull]);
    $display("PERF %s probe cycles: %0d request buffer full, %0d no credit, %0d other",
             name, probe_class[CycleRequestFull], probe_class[CycleNoCredit],
             probe_class[CycleOther]);
    $display("PERF %s %0d walks in %0d walk cycles, %0d bank refusals", name, probe_walks,
             probe_walk_cycles, probe_refusals);
  endfunction

  // ===========================================================================
  // Output collection
  // ===========================================================================

  logic [127:0] out_records[$];
  bit eop_seen;
  bit done_seen;
  status_e done_status;
  job_id_t done_job;

  always_ff @(posedge clk) begin
    if (done_valid) begin
      if (done_seen) $error("second done");
      done_seen   <= 1'b1;
      done_status <= done.status;
      done_job    <= done.job;
    end
  end

  always_ff @(posedge clk) begin
    stream_ready <= rst_n && (($urandom % 100) >= out_stall_pct);
    if (stream_valid && stream_ready) begin
      if ($test$plusargs("trace"))
        $display(
            "%0d beat pass=%0d lanes=%0d eop=%b status=%0d",
            cycle,
            dut.pass_q,
            stream.lanes,
            stream.eop,
            dut.u_unmatched.state_q
        );
      if (eop_seen) $error("record beat after eop");
      for (int l = 0; l < 4; l++) begin
        if (l < int'(stream.lanes)) out_records.push_back(stream.data[l*128+:128]);
      end
      if (stream.eop) eop_seen <= 1'b1;
    end
  end

  // ===========================================================================
  // Tables and reference join
  // ===========================================================================

  localparam int unsigned KeyLimit = 72;  // 68 key bytes padded to whole words

  typedef logic [KeyLimit*8-1:0] key_t;  // byte 0 in bits 7:0

  typedef struct {
    key_t        key;
    logic [63:0] row;
    bit          is_null;
  } row_t;

  row_t build_rows[$];
  row_t probe_rows[$];
  logic [127:0] expected[$];

  function automatic void reference(join_type_e kind);
    int unsigned matched[int];
    expected.delete();
    foreach (probe_rows[i]) begin
      int found;
      found = 0;
      if (!probe_rows[i].is_null) begin
        foreach (build_rows[j]) begin
          if (!build_rows[j].is_null && build_rows[j].key == probe_rows[i].key) begin
            found++;
            matched[j] = 1;
            if (kind inside {JoinInner, JoinLeft, JoinRight}) begin
              expected.push_back({build_rows[j].row, probe_rows[i].row});
            end
          end
        end
      end
      if (kind == JoinLeft && found == 0)
        expected.push_back({64'hFFFF_FFFF_FFFF_FFFF, probe_rows[i].row});
      if (kind == JoinSemi && found != 0) expected.push_back({probe_rows[i].row, 64'd0});
      if (kind == JoinAnti && found == 0) expected.push_back({probe_rows[i].row, 64'd0});
    end
    if (kind == JoinRight) begin
      foreach (build_rows[j]) begin
        if (!matched.exists(j)) expected.push_back({build_rows[j].row, 64'hFFFF_FFFF_FFFF_FFFF});
      end
    end
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================

  logic [7:0] key_bytes = 8'd8;
  spm_line_t area_base = 15'd4096;
  bit nullable = 0;

  function automatic int unsigned slot_bytes_of(int unsigned kb);
    return (((kb + 7) / 8 * 8 + 8) + 15) / 16 * 16;
  endfunction

  // Records of slot_bytes are cut into 16-byte lanes and sent densely, one to
  // four lanes a beat
  task automatic send_rows(bit probe_side);
    row_t rows[$];
    logic [127:0] lanes[$];
    int unsigned slot;
    int unsigned i;
    rows = probe_side ? probe_rows : build_rows;
    slot = slot_bytes_of(key_bytes);
    foreach (rows[r]) begin
      logic [80*8-1:0] record;
      record = '0;
      for (int b = 0; b < int'(key_bytes); b++) record[8*b+:8] = rows[r].key[8*b+:8];
      record[(slot-8)*8+:64] = rows[r].row;
      for (int l = 0; l < int'(slot / 16); l++) lanes.push_back(record[l*128+:128]);
    end
    i = 0;
    forever begin
      slot_beat_t  beat;
      int unsigned n;
      int unsigned want;
      beat = '0;
      n = 0;
      want = (slot == 16 || full_beats) ? 4 : 1 + $urandom % 4;
      while (n < want && i < lanes.size()) begin
        beat.data[n*128+:128] = lanes[i];
        n++;
        i++;
      end
      beat.lanes = 3'(n);
      beat.eop   = (i == lanes.size()) && ($urandom % 2 == 0 || n == 0);
      while (($urandom % 100) < in_gap_pct) @(negedge clk);
      rec = beat;
      rec_valid = 1'b1;
      forever begin
        bit fire;
        #1;
        fire = rec_ready;
        @(negedge clk);
        if (fire) break;
      end
      rec_valid = 1'b0;
      if (beat.eop) break;
    end
  endtask

  // Generators that the tests call many times take every input as an argument
  // and are kept out of line, which keeps the test sequence small to compile
  function automatic hjoin_cmd_t cmd_of(hjoin_phase_e phase, join_type_e kind, int unsigned rows,
                                        int unsigned area_lines, longint unsigned chain_bytes,
                                        logic [7:0] key_bytes, spm_line_t area_base,
                                        bit nullable);
    /* verilator no_inline_task */
    hjoin_cmd_t c;
    c = '0;
    c.job = 4'd3;
    c.pasid = 20'h12345;
    c.phase = phase;
    c.join_type = kind;
    c.shape = '{key_bytes: key_bytes, slot_bytes: 8'(slot_bytes_of(key_bytes))};
    c.build_rows = 64'(rows);
    c.area_base = area_base;
    c.area_lines = 16'(area_lines);
    c.chain_base = 64'h1_0000_0000;
    c.chain_bytes = 64'(chain_bytes);
    c.null_valid = nullable ? 4'b0001 : 4'b0000;
    c.null_pos = '0;
    c.null_last = '0;
    return c;
  endfunction

  function automatic hjoin_cmd_t make_cmd(hjoin_phase_e phase, join_type_e kind, int unsigned rows,
                                          int unsigned area_lines, longint unsigned chain_bytes);
    return cmd_of(phase, kind, rows, area_lines, chain_bytes, key_bytes, area_base, nullable);
  endfunction

  // One process drives every pass and the test tasks hand it their command.
  // Each task call is inlined by the simulator, and with the pass body copied
  // into every call site the test sequence took most of the build to compile.
  hjoin_cmd_t pass_cmd;
  status_e pass_status;
  longint unsigned pass_cycles;
  bit pass_pending = 0;
  bit pass_abort = 0;

  task automatic run_pass(hjoin_cmd_t c, output status_e status, output longint unsigned cycles);
    pass_cmd = c;
    pass_pending = 1;
    wait (!pass_pending);
    status = pass_status;
    cycles = pass_cycles;
  endtask

  initial begin
    forever begin
      wait (pass_pending);
      drive_pass(pass_cmd, pass_status, pass_cycles);
      pass_pending = 0;
    end
  end

  task automatic drive_pass(hjoin_cmd_t c, output status_e status, output longint unsigned cycles);
    longint unsigned start;
    @(negedge clk);
    cmd = c;
    cmd_valid = 1'b1;
    forever begin
      bit fire;
      #1;
      fire = cmd_ready;
      @(negedge clk);
      if (fire) break;
    end
    cmd_valid = 1'b0;
    start = cycle;
    done_seen = 0;
    fork
      begin
        if (c.phase != HjoinUnmatched) send_rows(c.phase == HjoinProbe);
      end
      begin
        while (!done_seen && !pass_abort) @(negedge clk);
      end
    join_any
    while (!done_seen && !pass_abort) @(negedge clk);
    status = done_status;
    cycles = cycle - start;
    if (done_job != c.job) $error("done for job %0d", done_job);
    disable fork;
    rec_valid = 1'b0;
    @(negedge clk);
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void check(string name, bit ok, string detail);
    if (ok) begin
      passes++;
      $display("PASS %s", name);
    end else begin
      failures++;
      $display("FAIL %s: %s", name, detail);
    end
  endfunction

  function automatic bit same_multiset(logic [127:0] a[$], logic [127:0] b[$], output string why);
    /* verilator no_inline_task */
    int unsigned count[logic [127:0]];
    why = "";
    if (a.size() != b.size()) begin
      why = $sformatf("%0d records, expected %0d", a.size(), b.size());
      return 0;
    end
    foreach (a[i]) count[a[i]] = count.exists(a[i]) ? count[a[i]] + 1 : 1;
    foreach (b[i]) begin
      if (!count.exists(b[i]) || count[b[i]] == 0) begin
        why = $sformatf("missing %032h", b[i]);
        return 0;
      end
      count[b[i]]--;
    end
    return 1;
  endfunction

  // Hash H of a normalized key of the given length
  function automatic logic [63:0] key_hash(key_t key, int unsigned bytes);
    /* verilator no_inline_task */
    logic [63:0] x;
    logic [63:0] word;
    x = '0;
    for (int unsigned j = 0; j < (bytes + 7) / 8; j++) begin
      for (int b = 0; b < 8; b++) word[8*(7-b)+:8] = key[64*j+8*b+:8];
      x = {x[58:0], x[63:59]} ^ word;
    end
    x = x ^ (x >> 31);
    x = x * 64'h9E3779B97F4A7C15;
    return x ^ (x >> 29);
  endfunction

  // Another key with the same fold, and so the same H, bucket and
  // fingerprint: word 0 changes by d and word 1 by d rotated left by 5
  function automatic key_t fold_twin(key_t key, logic [63:0] d);
    /* verilator no_inline_task */
    key_t twin;
    logic [63:0] d1;
    twin = key;
    d1 = {d[58:0], d[63:59]};
    for (int b = 0; b < 8; b++) begin
      twin[8*b+:8] = twin[8*b+:8] ^ d[8*(7-b)+:8];
      twin[64+8*b+:8] = twin[64+8*b+:8] ^ d1[8*(7-b)+:8];
    end
    return twin;
  endfunction

  // Walk every bucket and chain in the scratchpad and chain memory models and
  // collect the stored tuples, which must be exactly the kept build rows. An
  // insert takes the lowest free slot, so no tuple sits above a free slot.
  function automatic bit table_holds_build(join_type_e kind, output string why);
    logic [127:0] stored[$];
    logic [127:0] wanted[$];
    int unsigned slot;
    int unsigned half;
    int unsigned base;
    half = ((build_rows.size() * 5 + 255) / 256) * 8;
    slot = slot_bytes_of(key_bytes);
    if (half < 8) half = 8;
    base = area_base;
    for (int unsigned b = 0; b < 2 * half; b++) begin
      beat_t line;
      int unsigned hops;
      logic [15:0] tags;
      line = spm_read(base + b);
      hops = 0;
      tags = line[3*128+64+:64] == '1 ? line[3*128+32+:16] : '0;
      forever begin
        logic [127:0] last;
        bit gap;
        gap = 0;
        for (int s = 0; s < 4; s++) begin
          if (line[s*128+64+:64] != '1) begin
            logic [3:0] tag;
            tag = '0;
            for (int n = 0; n < 16; n++) tag ^= line[s*128+4*n+:4];
            if (hops != 0 && !tags[tag]) begin
              why = $sformatf("bucket %0d hop %0d slot %0d has tag %0d missing from its link", b,
                              hops, s, tag);
              return 0;
            end
            stored.push_back(line[s*128+:128]);
            if (gap) begin
              why = $sformatf("bucket %0d hop %0d has slot %0d filled above a free slot", b,
                              hops, s);
              return 0;
            end
          end else begin
            gap = 1;
          end
        end
        last = line[3*128+:128];
        if (last[127:64] != '1 || !last[63]) break;
        if (last[62]) line = chain_mem[64'h1_0000_0000+64'(last[31:0])*64];
        else line = spm_read(last[31:0]);
        hops++;
        if (hops > 100000) break;
      end
    end
    // A long key leaves its hash and its input position in the slot, and its
    // whole record at that position of the tuple store
    foreach (build_rows[j]) begin
      if (!build_rows[j].is_null || kind == JoinRight) begin
        if (slot == 16) wanted.push_back({build_rows[j].row, build_rows[j].key[63:0]});
        else wanted.push_back({64'(j), key_hash(build_rows[j].key, key_bytes)});
      end
      if (slot > 16) begin
        logic [80*8-1:0] record;
        logic [80*8-1:0] want;
        int unsigned first;
        first = j * slot / 16;
        for (int l = 0; l < int'(slot / 16); l++) begin
          beat_t line;
          line = spm_read(base + 2 * half + (first + l) / 4);
          record[l*128+:128] = line[((first+l)%4)*128+:128];
        end
        want = '0;
        for (int b = 0; b < int'(key_bytes); b++) want[8*b+:8] = build_rows[j].key[8*b+:8];
        want[(slot-8)*8+:64] = build_rows[j].row;
        for (int b = 0; b < int'(slot); b++) begin
          if (record[8*b+:8] != want[8*b+:8]) begin
            why = $sformatf("tuple %0d byte %0d is %02h, expected %02h", j, b, record[8*b+:8],
                            want[8*b+:8]);
            return 0;
          end
        end
      end
    end
    return same_multiset(stored, wanted, why);
  endfunction

  // Joins are run by one process too, for the same reason as the passes
  string join_name;
  join_type_e join_kind;
  int unsigned join_area;
  longint unsigned join_chain;
  logic [127:0] join_order[$];
  bit join_pending = 0;

  task automatic join_case(string name, join_type_e kind, int unsigned area_lines = 0,
                           longint unsigned chain_bytes = 64'h10_0000,
                           output logic [127:0] order[$]);
    join_name = name;
    join_kind = kind;
    join_area = area_lines;
    join_chain = chain_bytes;
    join_pending = 1;
    wait (!join_pending);
    order = join_order;
  endtask

  initial begin
    forever begin
      wait (join_pending);
      drive_join(join_name, join_kind, join_area, join_chain, join_order);
      join_pending = 0;
    end
  end

  // Build then probe, then the unmatched pass of a right outer join. An
  // aborted pass ends the join without a verdict, which the caller gives.
  task automatic drive_join(string name, join_type_e kind, int unsigned area_lines,
                            longint unsigned chain_bytes, output logic [127:0] order[$]);
    status_e status;
    longint unsigned cycles;
    string why;
    int unsigned area;
    area = area_lines != 0 ? area_lines : ((build_rows.size() * 32 + 65535) / 65536) * 1024;
    reference(kind);
    out_records.delete();
    eop_seen = 0;
    run_pass(make_cmd(HjoinBuild, kind, build_rows.size(), area, chain_bytes), status, cycles);
    if (pass_abort) return;
    if (status != StatusOk) begin
      check(name, 0, $sformatf("build status %0d", status));
      return;
    end
    if (!table_holds_build(kind, why)) begin
      check({name, "_table"}, 0, why);
      return;
    end
    run_pass(make_cmd(HjoinProbe, kind, build_rows.size(), area, chain_bytes), status, cycles);
    if (pass_abort) return;
    if (status != StatusOk) begin
      check(name, 0, $sformatf("probe status %0d", status));
      return;
    end
    if (!eop_seen) begin
      check(name, 0, "probe pass ended without eop");
      return;
    end
    if (kind == JoinRight) begin
      eop_seen = 0;
      run_pass(make_cmd(HjoinUnmatched, kind, build_rows.size(), area, chain_bytes), status,
               cycles);
      if (pass_abort) return;
      if (status != StatusOk || !eop_seen) begin
        check(name, 0, $sformatf("unmatched pass status %0d eop %0d", status, eop_seen));
        return;
      end
    end
    order = out_records;
    check(name, same_multiset(out_records, expected, why), why);
  endtask

  // ===========================================================================
  // Table generators
  // ===========================================================================

  int unsigned shared_prefix = 0;

  // Key bytes below shared_prefix are equal in every key, the others follow
  // from the value, with the value itself big-endian in the last 8 bytes
  function automatic key_t long_key_of(longint unsigned value, int unsigned bytes,
                                      int unsigned prefix);
    /* verilator no_inline_task */
    key_t k;
    k = '0;
    for (int b = 0; b < int'(bytes); b++) begin
      if (b < int'(prefix)) k[8*b+:8] = 8'h70 + 8'(b % 7);
      else if (b + 8 < int'(bytes)) k[8*b+:8] = 8'(value * 131 + 64'(b) * 17);
      else k[8*b+:8] = 8'(value >> (8 * (int'(bytes) - 1 - b)));
    end
    return k;
  endfunction

  function automatic key_t key_value(longint unsigned value, int unsigned bytes,
                                     int unsigned prefix);
    /* verilator no_inline_task */
    key_t k;
    if (bytes > 8) return long_key_of(value, bytes, prefix);
    // big-endian value in bytes 0 to bytes - 1
    k = '0;
    for (int b = 0; b < 8; b++) begin
      if (b < int'(bytes)) k[8*b+:8] = 8'(value >> (8 * (int'(bytes) - 1 - b)));
    end
    return k;
  endfunction

  function automatic key_t key_of(longint unsigned value);
    return key_value(value, key_bytes, shared_prefix);
  endfunction

  function automatic row_t row_of(longint unsigned value, longint unsigned row_id, bit null_key,
                                  bit nullable, int unsigned bytes, int unsigned prefix);
    /* verilator no_inline_task */
    row_t r;
    r.row = row_id;
    r.is_null = nullable && null_key;
    if (nullable && bytes > 8) begin
      // one null byte, then the value bytes of a column one byte narrower
      r.key = null_key ? '0 : long_key_of(value, bytes - 1, prefix) << 8;
      r.key[7:0] = null_key ? 8'h00 : 8'h01;
    end else if (nullable) begin
      r.key = key_value(null_key ? 0 : value, bytes, prefix);
      r.key[7:0] = null_key ? 8'h00 : 8'h01;
    end else begin
      r.key = key_value(value, bytes, prefix);
    end
    return r;
  endfunction

  function automatic row_t make_row(longint unsigned value, longint unsigned row_id, bit null_key);
    return row_of(value, row_id, null_key, nullable, key_bytes, shared_prefix);
  endfunction

  function automatic void fill(int unsigned builds, int unsigned probes, int unsigned range,
                               int unsigned null_pct = 0);
    build_rows.delete();
    probe_rows.delete();
    for (int unsigned i = 0; i < builds; i++) begin
      build_rows.push_back(make_row($urandom % range, 64'(i) + 64'h100, ($urandom % 100) < null_pct
                           ));
    end
    for (int unsigned i = 0; i < probes; i++) begin
      probe_rows.push_back(make_row(
                           $urandom % range, 64'(i) + 64'h9000_0000, ($urandom % 100) < null_pct));
    end
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // ===========================================================================
  // Test list
  // ===========================================================================

  join_type_e kinds[5] = '{JoinInner, JoinLeft, JoinRight, JoinSemi, JoinAnti};

  typedef struct {
    int unsigned bytes;
    int unsigned prefix;
    bit          nullable;
    int unsigned range;
    int unsigned stall;
  } shape_t;

  // A nullable key has the null byte in front of the shared value bytes
  shape_t long_shapes[6] = '{
      '{bytes: 16, prefix: 8, nullable: 0, range: 200, stall: 10},
      '{bytes: 24, prefix: 9, nullable: 0, range: 150, stall: 20},
      '{bytes: 40, prefix: 32, nullable: 0, range: 100, stall: 0},
      '{bytes: 64, prefix: 63, nullable: 0, range: 200, stall: 15},
      '{bytes: 9, prefix: 7, nullable: 1, range: 200, stall: 10},
      '{bytes: 68, prefix: 40, nullable: 1, range: 120, stall: 25}
  };

  function automatic void set_stalls(int unsigned pct);
    bank_stall_pct = pct;
    out_stall_pct  = pct;
    in_gap_pct     = pct;
    mem_stall_pct  = pct;
  endfunction

  // One pass that must end with the given status
  task automatic status_case(string name, hjoin_phase_e phase, join_type_e kind, int unsigned area,
                             longint unsigned chain_bytes, status_e want);
    status_e status;
    longint unsigned cycles;
    eop_seen = 0;
    run_pass(make_cmd(phase, kind, build_rows.size(), area, chain_bytes), status, cycles);
    check(name, status == want, $sformatf("status %0d, expected %0d", status, want));
  endtask

  // Kill the job once the pass has run for the given number of cycles
  task automatic kill_case(string name, hjoin_phase_e phase, int unsigned after);
    status_e status;
    longint unsigned cycles;
    eop_seen = 0;
    fork
      run_pass(make_cmd(phase, JoinInner, build_rows.size(), 0, 64'h10_0000), status, cycles);
      begin
        repeat (after) @(negedge clk);
        job_kill = 16'h0008;
        @(negedge clk);
        job_kill = '0;
      end
    join
    check(name, done_job == 4'd3, "no done after kill");
  endtask

  // Reset in the middle of a pass, checking that no port is active in reset
  task automatic reset_case(string name, hjoin_phase_e phase, int unsigned after);
    eop_seen = 0;
    fork
      begin
        @(negedge clk);
        cmd = make_cmd(phase, JoinInner, build_rows.size(), 1024, 64'h10_0000);
        cmd_valid = 1'b1;
        @(negedge clk);
        cmd_valid = 1'b0;
        send_rows(phase == HjoinProbe);
      end
      begin
        repeat (after) @(negedge clk);
      end
    join_any
    disable fork;
    rec_valid = 1'b0;
    rst_n = 1'b0;
    #1;
    check({name, "_ports_idle"},
          !rec_ready && !cmd_ready && !stream_valid && !spm_wr_valid &&
          spm_rd_valid == '0 && !chain_rd_req_valid && !chain_wr_req_valid,
          "port active in reset");
    repeat (2) @(negedge clk);
    check({name, "_ports_held"}, !rec_ready && !cmd_ready, "port ready in reset");
    rst_n = 1'b1;
  endtask

  // Uniform or skewed probe side against 8-byte keys, probes a cycle printed
  task automatic rate_case(string name, int unsigned builds, int unsigned probes, bit skewed);
    status_e status;
    longint unsigned build_cycles;
    longint unsigned probe_cycles;
    int unsigned area;
    real rate;
    build_rows.delete();
    probe_rows.delete();
    for (int unsigned i = 0; i < builds; i++) begin
      build_rows.push_back(make_row({$urandom, $urandom}, 64'(i), 0));
    end
    for (int unsigned i = 0; i < probes; i++) begin
      int unsigned pick;
      if (skewed) begin
        // Zipf-like with exponent 1: log-uniform rank
        real u;
        u = real'($urandom) / 4294967296.0;
        pick = int'($floor($pow(real'(builds), u))) - 1;
      end else begin
        pick = $urandom % builds;
      end
      probe_rows.push_back(make_row(0, 64'(i) + 64'h4000_0000, 0));
      probe_rows[i].key = build_rows[pick].key;
    end
    set_stalls(0);
    area = ((builds * 32 + 65535) / 65536) * 1024;
    area_base = 0;
    run_pass(make_cmd(HjoinBuild, JoinInner, builds, area, 64'h100_0000), status, build_cycles);
    out_records.delete();
    eop_seen = 0;
    clear_probe_counts();
    run_pass(make_cmd(HjoinProbe, JoinInner, builds, area, 64'h100_0000), status, probe_cycles);
    show_probe_counts(name);
    area_base = 4096;
    rate = real'(probes) / real'(probe_cycles);
    $display(
        "PERF %s build %0d tuples in %0d cycles, %0d probes in %0d cycles, %.2f probes a cycle",
        name, builds, build_cycles, probes, probe_cycles, rate);
    check(name, status == StatusOk && out_records.size() >= probes, "rate run did not complete");
  endtask

  // Nullable 9-byte keys, each prefix match confirmed on the tuple store
  task automatic long_rate_case(string name, int unsigned builds, int unsigned probes);
    status_e status;
    longint unsigned build_cycles;
    longint unsigned probe_cycles;
    string why;
    key_bytes = 9;
    shared_prefix = 7;
    nullable = 1;
    fill(builds, probes, builds, 2);
    reference(JoinInner);
    set_stalls(0);
    run_pass(make_cmd(HjoinBuild, JoinInner, builds, 4096, 64'h10_0000), status, build_cycles);
    out_records.delete();
    eop_seen = 0;
    run_pass(make_cmd(HjoinProbe, JoinInner, builds, 4096, 64'h10_0000), status, probe_cycles);
    $display("PERF %s %0d probes in %0d cycles, %.2f probes a cycle", name, probes, probe_cycles,
             real'(probes) / real'(probe_cycles));
    check(name, status == StatusOk && same_multiset(out_records, expected, why), why);
    nullable = 0;
    shared_prefix = 0;
    key_bytes = 8;
  endtask

  // Distinct 64-byte keys that share their first 16 bytes, every probe key
  // taken from the build side
  task automatic long_prefix_rate_case(string name, int unsigned builds, int unsigned probes);
    status_e status;
    longint unsigned build_cycles;
    longint unsigned probe_cycles;
    string why;
    string table_why;
    bit table_ok;
    real rate;
    key_bytes = 64;
    shared_prefix = 16;
    build_rows.delete();
    probe_rows.delete();
    for (int unsigned i = 0; i < builds; i++) build_rows.push_back(make_row(64'(i), 64'(i), 0));
    for (int unsigned i = 0; i < probes; i++) begin
      probe_rows.push_back(make_row(64'($urandom % builds), 64'(i) + 64'h4000_0000, 0));
    end
    reference(JoinInner);
    set_stalls(0);
    full_beats = 1;
    run_pass(make_cmd(HjoinBuild, JoinInner, builds, 16384, 64'h10_0000), status, build_cycles);
    table_ok = table_holds_build(JoinInner, table_why);
    check({name, "_table"}, status == StatusOk && table_ok, table_why);
    out_records.delete();
    eop_seen = 0;
    run_pass(make_cmd(HjoinProbe, JoinInner, builds, 16384, 64'h10_0000), status, probe_cycles);
    rate = real'(probes) / real'(probe_cycles);
    $display("PERF %s build %0d tuples in %0d cycles, %0d probes in %0d cycles, %.2f probes a cycle",
             name, builds, build_cycles, probes, probe_cycles, rate);
    check(name, status == StatusOk && same_multiset(out_records, expected, why), why);
    check({name, "_rate"}, rate >= 0.5, $sformatf("%.2f probes a cycle", rate));
    full_beats = 0;
    shared_prefix = 0;
    key_bytes = 8;
  endtask

  // Every build key equal, so each probe walks the whole chain. More than one
  // pair a cycle needs chain lines requested ahead and several pairs a beat.
  task automatic chain_rate_case(string name, int unsigned builds, int unsigned probes);
    status_e status;
    longint unsigned build_cycles;
    longint unsigned probe_cycles;
    string why;
    real rate;
    fill(builds, probes, 1);
    reference(JoinInner);
    set_stalls(0);
    run_pass(make_cmd(HjoinBuild, JoinInner, builds, 1024, 64'h10_0000), status, build_cycles);
    out_records.delete();
    eop_seen = 0;
    run_pass(make_cmd(HjoinProbe, JoinInner, builds, 1024, 64'h10_0000), status, probe_cycles);
    rate = real'(out_records.size()) / real'(probe_cycles);
    $display("PERF %s build %0d tuples in %0d cycles, %0d pairs in %0d cycles, %.2f pairs a cycle",
             name, builds, build_cycles, out_records.size(), probe_cycles, rate);
    check(name, status == StatusOk && same_multiset(out_records, expected, why), why);
    check({name, "_rate"}, rate > 1.0, $sformatf("%.2f pairs a cycle", rate));
  endtask

  // One key in a small area, so the chain lives in memory. A walk must have
  // more than one line in flight, so the reads come in bursts, and each
  // memory chain line is written once.
  task automatic memory_walk_case(string name, int unsigned area);
    logic [127:0] order[$];
    longint unsigned start;
    longint unsigned walk_cycles;
    start = cycle;
    chain_writes = 0;
    chain_written.delete();
    join_case(name, JoinInner, area, 64'h10_0000, order);
    walk_cycles = cycle - start;
    $display("PERF %s %0d chain lines in %0d requests, %0d cycles", name, chain_reads,
             chain_requests, walk_cycles);
    check({name, "_in_bursts"}, chain_requests != 0 && chain_reads >= 4 * chain_requests, $sformatf(
          "%0d lines in %0d requests", chain_reads, chain_requests));
    check({name, "_written_once"}, chain_writes != 0 && chain_writes == chain_written.num(),
          $sformatf("%0d writes to %0d lines", chain_writes, chain_written.num()));
  endtask

  // One key whose chain is nearly all in memory, walked by a few probes at
  // 300 cycles of read latency. Each probe reads the whole memory chain, so
  // the rate is the memory chain lines used a cycle over the probe pass.
  task automatic memory_chain_rate_case(string name, int unsigned builds, int unsigned probes);
    status_e status;
    longint unsigned build_cycles;
    longint unsigned probe_cycles;
    int unsigned saved_latency;
    int unsigned memory_lines;
    string why;
    int unsigned area;
    real rate;
    saved_latency = mem_latency;

    // Buckets for the build rows and two overflow lines, as in the table layout
    area = ((builds * 5 + 255) / 256) * 16 + 2;
    fill(builds, probes, 1);
    reference(JoinInner);
    set_stalls(5);
    mem_latency = 300;
    chain_written.delete();
    run_pass(make_cmd(HjoinBuild, JoinInner, builds, area, 64'h10_0000), status, build_cycles);
    check({name, "_build"}, status == StatusOk, $sformatf("build status %0d", status));
    memory_lines = chain_written.num();
    out_records.delete();
    eop_seen = 0;
    chain_requests = 0;
    run_pass(make_cmd(HjoinProbe, JoinInner, builds, area, 64'h10_0000), status, probe_cycles);
    rate = real'(memory_lines) * real'(probes) / real'(probe_cycles);
    $display("PERF %s %0d memory chain lines, %0d probes, %0d bursts, %0d cycles, %.3f lines a cycle",
             name, memory_lines, probes, chain_requests, probe_cycles, rate);
    check(name, status == StatusOk && same_multiset(out_records, expected, why), why);
    check({name, "_rate"}, rate > 0.5, $sformatf("%.3f lines a cycle", rate));
    mem_latency = saved_latency;
  endtask

  // Two keys in separate memory chains that interleave, so a walk of one
  // reads lines of the other and drops them. An error response on a dropped
  // line has no effect, and one on a used line ends the probe.
  task automatic dropped_error_case(string name);
    logic [127:0] order[$];
    status_e status;
    longint unsigned cycles;
    int unsigned marked;
    bit mixed;
    mixed = 1;
    for (int attempt = 0; attempt < 8 && mixed; attempt++) begin
      key_t one;
      key_t two;

      // Each attempt uses another pair of keys, until their chains are apart
      one = key_of(64'(2 * attempt + 7));
      two = key_of(64'(2 * attempt + 8));
      fill(150, 30, 2);
      foreach (build_rows[i]) build_rows[i].key = (build_rows[i].key == key_of(0)) ? one : two;
      foreach (probe_rows[i]) probe_rows[i].key = build_rows[0].key;
      chain_mem.delete();
      join_case({name, "_clean"}, JoinInner, 50, 64'h10_0000, order);
      mixed = 0;
      marked = 0;
      chain_bad.delete();
      foreach (chain_mem[a]) begin
        bit own;
        bit other;
        own   = 0;
        other = 0;
        for (int s = 0; s < 3; s++) begin
          if (chain_mem[a][s*128+:64] == build_rows[0].key[63:0]) own = 1;
          else if (chain_mem[a][s*128+64+:64] != '1) other = 1;
        end
        if (own && other) mixed = 1;
        if (!own && other) begin
          chain_bad[a] = 1;
          marked++;
        end
      end
    end
    check({name, "_setup"}, !mixed && marked != 0, "no separate chains to mark");
    chain_reads = 0;
    join_case({name, "_dropped"}, JoinInner, 50, 64'h10_0000, order);
    check({name, "_dropped_read"}, chain_reads != 0, "no chain lines read");
    chain_bad.delete();
    foreach (chain_mem[a]) begin
      for (int s = 0; s < 3; s++) begin
        if (chain_mem[a][s*128+:64] == build_rows[0].key[63:0]) chain_bad[a] = 1;
      end
    end
    status_case({name, "_used"}, HjoinProbe, JoinInner, 50, 64'h10_0000, StatusMemoryError);
    chain_bad.delete();
  endtask

  // A pass that stops making progress fails here rather than at the watchdog,
  // and the DUT is reset for the cases after it
  task automatic bounded_join_case(string name, join_type_e kind, int unsigned area,
                                   int unsigned budget);
    logic [127:0] order[$];
    bit finished;
    finished = 0;
    fork
      begin
        join_case(name, kind, area, 64'h10_0000, order);
        finished = 1;
      end
      repeat (budget) @(negedge clk);
    join_any
    disable fork;
    if (!finished) begin
      check(name, 0, $sformatf("no done within %0d cycles", budget));
      pass_abort = 1;
      wait (!join_pending);
      pass_abort = 0;
      rec_valid = 1'b0;
      cmd_valid = 1'b0;
      reset_dut();
    end
  endtask

  // Kill a probe once its chain reads are on the port. The pass must end
  // without waiting for lines that are dropped.
  task automatic memory_kill_case(string name);
    status_e status;
    longint unsigned cycles;
    int unsigned seen;
    eop_seen = 0;
    seen = chain_reads;
    fork
      run_pass(make_cmd(HjoinProbe, JoinInner, build_rows.size(), 50, 64'h10_0000), status, cycles);
      begin
        while (chain_reads == seen) @(negedge clk);
        repeat (3) @(negedge clk);
        job_kill = 16'h0008;
        @(negedge clk);
        // The kill is held until the chain bursts of the job are off the port
        while (rd_queue.size() != 0) @(negedge clk);
        job_kill = '0;
      end
    join
    check(name, done_job == 4'd3 && status == StatusAborted, $sformatf(
          "status %0d after kill", status));
  endtask

  task automatic functional_tests();
    logic [127:0] order_a[$];
    logic [127:0] order_b[$];
    // Directed small join
    key_bytes = 8;
    fill(40, 60, 30);
    join_case("inner_small", JoinInner, 0, 64'h10_0000, order_a);

    // Every join type, random sizes, with backpressure on every port
    foreach (kinds[k]) begin
      set_stalls(25);
      fill(300 + $urandom % 300, 500, 400);
      join_case($sformatf("random_%s", kinds[k].name()), kinds[k], 0, 64'h10_0000, order_a);
    end

    // Duplicates on both sides
    foreach (kinds[k]) begin
      set_stalls(10);
      fill(120, 120, 6);
      join_case($sformatf("duplicates_%s", kinds[k].name()), kinds[k], 0, 64'h10_0000, order_a);
    end

    // Inserts back to back into one bucket pair, chains on chip
    set_stalls(0);
    fill(64, 40, 1);
    join_case("hammer_one_bucket", JoinInner, 0, 64'h10_0000, order_a);
    set_stalls(30);
    fill(200, 50, 2);
    join_case("hammer_two_keys_stalled", JoinLeft, 0, 64'h10_0000, order_a);

    chain_rate_case("chain_rate_equal_keys", 600, 50);

    // All build keys equal, so the chain spills from the overflow area to memory
    foreach (kinds[k]) begin
      set_stalls(15);
      fill(150, 40, 1);
      for (int i = 0; i < 10; i++) probe_rows[i].key = key_of(64'hDEAD);
      join_case($sformatf("chain_spill_%s", kinds[k].name()), kinds[k], 80, 64'h10_0000, order_a);
    end
    check("chain_spill_used_memory", chain_writes != 0 && chain_reads != 0, "no chain traffic");

    // Unmatched build tuples in memory chain lines, scanned with the output
    // stalled so that chain lines arrive while a beat is still held
    set_stalls(50);
    fill(150, 40, 2);
    foreach (probe_rows[i]) probe_rows[i].key = key_of(0);
    scan_chain_reads = 0;
    bounded_join_case("unmatched_memory_chain_stalled", JoinRight, 80, 200000);
    check("unmatched_memory_chain_read", scan_chain_reads != 0, "no chain line read by the scan");

    // A chain almost all in memory is read a burst at a time
    set_stalls(0);
    fill(150, 20, 1);
    chain_reads = 0;
    chain_requests = 0;
    memory_walk_case("memory_chain_bursts", 50);

    // Memory chain walked near the port rate, then errors on dropped lines
    memory_chain_rate_case("memory_chain_rate", 3000, 6);
    set_stalls(10);
    dropped_error_case("memory_error_dropped_line");

    // More memory chains than the build caches, so partly filled lines are
    // evicted and written before they are full. The end of the build writes
    // at most four partly filled lines, the rest are evictions.
    foreach (kinds[k]) begin
      int unsigned partial;
      set_stalls(10);
      fill(150, 60, 12);
      chain_writes = 0;
      chain_written.delete();
      join_case($sformatf("memory_chains_evicted_%s", kinds[k].name()), kinds[k], 50, 64'h10_0000,
                order_a);
      partial = 0;
      foreach (chain_written[addr]) begin
        bit open_line;
        open_line = 1'b0;
        for (int s = 0; s < 3; s++) if (chain_mem[addr][s*128+64+:64] == '1) open_line = 1'b1;
        if (open_line) partial++;
      end
      check($sformatf("memory_chains_evicted_%s_written_once", kinds[k].name()),
            chain_writes == chain_written.num() && partial > 4, $sformatf(
            "%0d writes to %0d memory chain lines, %0d partly filled",
            chain_writes,
            chain_written.num(),
            partial
            ));
    end

    // Kill while a memory chain is walked, then a clean join
    set_stalls(10);
    fill(150, 40, 1);
    join_case("before_kill_memory_walk", JoinInner, 50, 64'h10_0000, order_a);
    memory_kill_case("kill_memory_walk");
    fill(300, 300, 100);
    join_case("after_kill_memory_walk", JoinInner, 0, 64'h10_0000, order_a);

    // Empty sides
    foreach (kinds[k]) begin
      set_stalls(10);
      fill(0, 50, 10);
      join_case($sformatf("empty_build_%s", kinds[k].name()), kinds[k], 1024, 64'h10_0000, order_a);
      fill(50, 0, 10);
      join_case($sformatf("empty_probe_%s", kinds[k].name()), kinds[k], 0, 64'h10_0000, order_a);
    end

    // Null keys on both sides, nulls first (0x00 marks a null)
    nullable  = 1;
    key_bytes = 5;
    foreach (kinds[k]) begin
      set_stalls(10);
      fill(200, 200, 40, 20);
      join_case($sformatf("null_keys_%s", kinds[k].name()), kinds[k], 0, 64'h10_0000, order_a);
    end
    nullable  = 0;

    // Four-byte keys with zero padding
    key_bytes = 4;
    set_stalls(10);
    fill(300, 300, 200);
    join_case("key_4_bytes", JoinInner, 0, 64'h10_0000, order_a);
    key_bytes = 8;

    // Long keys with shared prefixes, each prefix match confirmed on the store
    foreach (long_shapes[c]) begin
      key_bytes = long_shapes[c].bytes;
      shared_prefix = long_shapes[c].prefix;
      nullable = long_shapes[c].nullable;
      foreach (kinds[k]) begin
        set_stalls(long_shapes[c].stall);
        fill(150 + $urandom % 150, 200, long_shapes[c].range, nullable ? 20 : 0);
        join_case($sformatf(
                  "long_%0d_prefix_%0d%s_%s",
                  key_bytes,
                  shared_prefix,
                  nullable ? "_nullable" : "",
                  kinds[k].name()
                  ), kinds[k], 0, 64'h10_0000, order_a);
      end
    end
    nullable = 0;

    // Build keys come in pairs of equal H, so every probe finds a fingerprint
    // match that the full-key compare must refuse. Some twins are duplicated
    // to put them in chains on chip and in memory.
    key_bytes = 24;
    shared_prefix = 9;
    foreach (kinds[k]) begin
      int unsigned twins;
      set_stalls(15);
      fill(160, 200, 100);
      twins = build_rows.size();
      for (int unsigned i = 0; i < twins; i += 2) begin
        build_rows[i].key = fold_twin(build_rows[i+1].key, {$urandom, $urandom} | 64'd1);
      end
      for (int unsigned i = 0; i < 60; i++) begin
        row_t twin;
        twin = build_rows[i%4];
        twin.row = 64'(i) + 64'h8000;
        build_rows.push_back(twin);
      end
      for (int unsigned i = 0; i < probe_rows.size(); i += 3) begin
        probe_rows[i].key = fold_twin(probe_rows[i].key, 64'h0100_0000_0000_0001);
      end
      join_case($sformatf("long_fingerprint_twins_%s", kinds[k].name()), kinds[k], 200,
                64'h10_0000, order_a);
      check($sformatf("long_fingerprint_twins_%s_hash", kinds[k].name()),
            key_hash(build_rows[0].key, 24) == key_hash(build_rows[1].key, 24) &&
            build_rows[0].key != build_rows[1].key, "twin keys differ in H or are equal");
    end

    // Long duplicate keys spill their chain to memory
    key_bytes = 40;
    shared_prefix = 32;
    foreach (kinds[k]) begin
      set_stalls(15);
      fill(300, 40, 2);
      join_case($sformatf("long_chain_spill_%s", kinds[k].name()), kinds[k], 340, 64'h10_0000,
                order_a);
    end

    // Long-key output order does not depend on stalls
    key_bytes = 64;
    shared_prefix = 63;
    set_stalls(0);
    fill(300, 300, 60);
    join_case("long_order_fast", JoinLeft, 0, 64'h10_0000, order_a);
    set_stalls(40);
    join_case("long_order_stalled", JoinLeft, 0, 64'h10_0000, order_b);
    check("long_order_deterministic", order_a == order_b, "record order changed with stalls");
    shared_prefix = 0;
    key_bytes = 8;

    // Output order depends only on the input, never on stalls
    set_stalls(0);
    fill(400, 400, 60);
    join_case("order_fast", JoinLeft, 0, 64'h10_0000, order_a);
    set_stalls(40);
    join_case("order_stalled", JoinLeft, 0, 64'h10_0000, order_b);
    check("order_deterministic", order_a == order_b, "record order changed with stalls");

    // Walks of chains in memory leave their results later than the probes
    // behind them, yet in the same place for every stall pattern
    foreach (kinds[k]) begin
      set_stalls(0);
      fill(150, 300, 8);
      join_case($sformatf("chain_order_fast_%s", kinds[k].name()), kinds[k], 80, 64'h10_0000,
                order_a);
      set_stalls(40);
      join_case($sformatf("chain_order_stalled_%s", kinds[k].name()), kinds[k], 80, 64'h10_0000,
                order_b);
      check($sformatf("chain_order_deterministic_%s", kinds[k].name()), order_a == order_b,
            "record order changed with stalls");
    end

    // Chain area in memory too small
    set_stalls(0);
    fill(150, 10, 1);
    status_case("scratch_overflow", HjoinBuild, JoinInner, 80, 64'd256, StatusScratchOverflow);

    // Uncorrectable bucket line seen by the probe
    fill(100, 100, 50);
    join_case("before_ecc", JoinInner, 0, 64'h10_0000, order_a);
    for (int unsigned l = 4096; l < 4096 + 64; l++) spm_bad[l] = 1;
    status_case("probe_ecc_error", HjoinProbe, JoinInner, 0, 64'h10_0000, StatusEccError);
    spm_bad.delete();

    // Error response on a chain line in memory
    fill(150, 20, 1);
    join_case("before_memory_error", JoinInner, 80, 64'h10_0000, order_a);
    foreach (chain_mem[a]) chain_bad[a] = 1;
    status_case("probe_memory_error", HjoinProbe, JoinInner, 80, 64'h10_0000, StatusMemoryError);
    chain_bad.delete();

    // Kill in mid-build and mid-probe, then a clean join
    set_stalls(20);
    fill(400, 400, 100);
    kill_case("kill_mid_build", HjoinBuild, 200);
    fill(300, 300, 100);
    join_case("after_kill_build", JoinInner, 0, 64'h10_0000, order_a);
    kill_case("kill_mid_probe", HjoinProbe, 60);
    fill(300, 300, 100);
    join_case("after_kill_probe", JoinRight, 0, 64'h10_0000, order_a);

    // Reset in mid-build and mid-probe, then a clean join
    fill(400, 400, 100);
    reset_case("reset_mid_build", HjoinBuild, 150);
    join_case("after_reset_build", JoinInner, 0, 64'h10_0000, order_a);
    reset_case("reset_mid_probe", HjoinProbe, 40);
    join_case("after_reset_probe", JoinAnti, 0, 64'h10_0000, order_a);

  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cmd_valid = 1'b0;
    rec_valid = 1'b0;
    rec = '0;
    cmd = '0;
    job_kill = '0;
    reset_dut();

    // A rate run alone skips the functional tests
    if (!$test$plusargs("perf_only")) functional_tests();

    long_rate_case("rate_long_9_nullable", 2000, 4000);

    // Probe rate, 8-byte keys, uniform and Zipf-like
    if ($test$plusargs("perf_full")) begin
      rate_case("rate_uniform", 65536, 65536, 0);
      rate_case("rate_zipf", 65536, 65536, 1);
    end else begin
      rate_case("rate_uniform_small", 8192, 8192, 0);
      rate_case("rate_zipf_small", 8192, 8192, 1);
    end

    long_prefix_rate_case("rate_long_64_prefix_16", 8192, 8192);

    $display("%0d passed, %0d failed", passes, failures);
    if (failures != 0) $fatal(1, "hjoin unit tests failed");
    $finish;
  end

  // Four million cycles, over five times a +perf_full run
  initial begin
    #40000000;
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passes, failures + 1);
    $fatal(1, "watchdog");
  end

endmodule
