// =============================================================================
// tb_part.sv : opw_part unit testbench with reference partitioner
// =============================================================================

module tb_part;

  import opw_pkg::*;

  localparam int unsigned MaxRecords = 6000;
  localparam int unsigned SpmLatency = 5;
  localparam int unsigned SpmLines = 1 << SpmLineWidth;
  localparam logic [63:0] HashMultiplier = 64'h9E3779B97F4A7C15;
  localparam job_id_t Job = 4'd5;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  part_cmd_t  cmd;
  logic       cmd_valid;
  logic       cmd_ready;
  part_done_t done;
  logic       done_valid;
  slot_beat_t rec;
  logic       rec_valid;
  logic       rec_ready;
  spm_req_t   spm_wr_req;
  logic       spm_wr_req_valid;
  logic       spm_wr_req_ready;
  spm_req_t   spm_rd_req;
  logic       spm_rd_req_valid;
  logic       spm_rd_req_ready;
  spm_rsp_t   spm_rd_rsp;
  logic       spm_rd_rsp_valid;
  wr_burst_t  wr_aw;
  logic       wr_aw_valid;
  logic       wr_aw_ready;
  wr_beat_t   wr_w;
  logic       wr_w_valid;
  logic       wr_w_ready;
  job_mask_t  job_kill;

  opw_part #(
      .Cfg(OpwDefaultCfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_sync_ni       (rst_n),
      .cmd_i             (cmd),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .done_o            (done),
      .done_valid_o      (done_valid),
      .rec_i             (rec),
      .rec_valid_i       (rec_valid),
      .rec_ready_o       (rec_ready),
      .spm_wr_req_o      (spm_wr_req),
      .spm_wr_req_valid_o(spm_wr_req_valid),
      .spm_wr_req_ready_i(spm_wr_req_ready),
      .spm_rd_req_o      (spm_rd_req),
      .spm_rd_req_valid_o(spm_rd_req_valid),
      .spm_rd_req_ready_i(spm_rd_req_ready),
      .spm_rd_rsp_i      (spm_rd_rsp),
      .spm_rd_rsp_valid_i(spm_rd_rsp_valid),
      .wr_aw_o           (wr_aw),
      .wr_aw_valid_o     (wr_aw_valid),
      .wr_aw_ready_i     (wr_aw_ready),
      .wr_w_o            (wr_w),
      .wr_w_valid_o      (wr_w_valid),
      .wr_w_ready_i      (wr_w_ready),
      .job_kill_next_i   (job_kill)
  );

  // ===========================================================================
  // Checks and knobs
  // ===========================================================================

  int unsigned errors = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  // The header write reports to the pass control only out of reset
  always @(negedge clk) begin
    if (!rst_n && u_dut.header_done) fail("header done in reset");
  end

  // Stall percentages of each port
  int unsigned rec_gap = 0;
  int unsigned spm_wr_stall = 0;
  int unsigned spm_rd_stall = 0;
  int unsigned aw_stall = 0;
  int unsigned w_stall = 0;
  bit          empty_eop = 1'b0;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // ===========================================================================
  // Reference partitioner
  // ===========================================================================

  function automatic logic [63:0] rotl5(logic [63:0] x);
    return {x[58:0], x[63:59]};
  endfunction

  function automatic logic [63:0] ref_hash(logic [7:0] key[MaxKeyBytes], int unsigned len);
    logic [63:0] x;
    logic [63:0] word;
    int unsigned words;
    x     = '0;
    words = (len + 7) / 8;
    for (int unsigned j = 0; j < words; j++) begin
      word = '0;
      for (int unsigned t = 0; t < 8; t++) begin
        word = {word[55:0], (8 * j + t < len) ? key[8*j+t] : 8'h00};
      end
      x = rotl5(x) ^ word;
    end
    x = x ^ (x >> 31);
    x = x * HashMultiplier;
    return x ^ (x >> 29);
  endfunction

  function automatic int unsigned ref_part(logic [7:0] key[MaxKeyBytes], int unsigned len,
                                           bit hash, int unsigned bits, int unsigned skip);
    logic [63:0] h;
    if (bits == 0) return 0;
    if (!hash) return int'({key[0], key[1]} >> (16 - bits));
    h = ref_hash(key, len) << skip;
    return int'(h >> (64 - bits));
  endfunction

  // ===========================================================================
  // Test data
  // ===========================================================================

  typedef enum {
    KeysRandom,
    KeysSame,
    KeysFew,
    KeysSorted,
    KeysZipf
  } keys_e;

  // Skewed keys: one of ZipfKeys distinct keys, key i drawn with weight 1 / (i + 1)
  localparam int unsigned ZipfKeys = 1024;

  logic [7:0] zipf_key[ZipfKeys][MaxKeyBytes];
  real        zipf_cdf[ZipfKeys];

  function automatic int unsigned zipf_pick();
    real         u;
    int unsigned low;
    int unsigned high;
    u    = zipf_cdf[ZipfKeys-1] * (real'($urandom) / 4294967296.0);
    low  = 0;
    high = ZipfKeys - 1;
    while (low < high) begin
      int unsigned mid;
      mid = (low + high) / 2;
      if (zipf_cdf[mid] > u) high = mid;
      else low = mid + 1;
    end
    return low;
  endfunction

  logic        [7:0] slot_mem      [MaxRecords][MaxSlotBytes];
  int unsigned       rec_part      [MaxRecords];
  int unsigned       num_records;
  int unsigned       key_bytes;
  int unsigned       slot_bytes;
  int unsigned       part_count    [1024];
  longint unsigned   part_offset   [1024];
  longint unsigned   required;
  addr_t             out_base;

  function automatic int unsigned slot_of(int unsigned kb);
    return ((((kb + 7) / 8) * 8 + 8 + 15) / 16) * 16;
  endfunction

  task automatic make_records(int unsigned n, int unsigned kb, keys_e kind, bit hash,
                              int unsigned bits, int unsigned skip);
    logic [7:0] key[MaxKeyBytes];
    logic [7:0] base_key[MaxKeyBytes];
    num_records = n;
    key_bytes   = kb;
    slot_bytes  = slot_of(kb);
    for (int unsigned i = 0; i < MaxKeyBytes; i++) base_key[i] = 8'($urandom);
    if (kind == KeysZipf) begin
      real total;
      total = 0.0;
      for (int unsigned k = 0; k < ZipfKeys; k++) begin
        for (int unsigned i = 0; i < MaxKeyBytes; i++) zipf_key[k][i] = 8'($urandom);
        total       = total + 1.0 / real'(k + 1);
        zipf_cdf[k] = total;
      end
    end
    for (int unsigned r = 0; r < n; r++) begin
      int unsigned pick;
      pick = (kind == KeysZipf) ? zipf_pick() : 0;
      for (int unsigned i = 0; i < MaxKeyBytes; i++) begin
        unique case (kind)
          KeysZipf:   key[i] = zipf_key[pick][i];
          KeysSame:   key[i] = base_key[i];
          KeysFew:    key[i] = (i == kb - 1) ? 8'($urandom_range(3)) : base_key[i];
          KeysSorted: key[i] = (i < 4) ? 8'((r * 977) >> (8 * (3 - i))) : base_key[i];
          default:    key[i] = 8'($urandom);
        endcase
        if (i >= kb) key[i] = 8'h00;
      end
      for (int unsigned b = 0; b < MaxSlotBytes; b++) slot_mem[r][b] = 8'h00;
      for (int unsigned b = 0; b < kb; b++) slot_mem[r][b] = key[b];
      for (int unsigned b = 0; b < 8; b++) slot_mem[r][slot_bytes-8+b] = 8'(r >> (8 * b));
      slot_mem[r][slot_bytes-1] = 8'($urandom);
      rec_part[r] = ref_part(key, kb, hash, bits, skip);
    end
  endtask

  task automatic load_records(logic [7:0] keys[3][MaxKeyBytes], int unsigned n, int unsigned kb,
                              bit hash, int unsigned bits);
    num_records = n;
    key_bytes   = kb;
    slot_bytes  = slot_of(kb);
    for (int unsigned r = 0; r < n; r++) begin
      for (int unsigned b = 0; b < MaxSlotBytes; b++) slot_mem[r][b] = 8'h00;
      for (int unsigned b = 0; b < kb; b++) slot_mem[r][b] = keys[r][b];
      for (int unsigned b = 0; b < 8; b++) slot_mem[r][slot_bytes-8+b] = 8'(r + 100 * b);
      rec_part[r] = ref_part(keys[r], kb, hash, bits, 0);
    end
  endtask

  // Section 11.2 layout
  task automatic plan_layout(int unsigned bits);
    int unsigned     parts;
    longint unsigned at;
    parts = 1 << bits;
    for (int unsigned j = 0; j < parts; j++) part_count[j] = 0;
    for (int unsigned r = 0; r < num_records; r++) part_count[rec_part[r]]++;
    at = ((16 * parts + 63) / 64) * 64;
    for (int unsigned j = 0; j < parts; j++) begin
      part_offset[j] = at;
      at += ((longint'(part_count[j]) * slot_bytes + 63) / 64) * 64;
    end
    required = at;
  endtask

  // ===========================================================================
  // Record source
  // ===========================================================================

  bit          src_active = 1'b0;
  int unsigned src_lane;
  int unsigned src_total;
  bit          rec_fire_q = 1'b0;
  int unsigned first_fire_cycle;
  int unsigned last_fire_cycle;
  bit          seen_first;

  always @(posedge clk) rec_fire_q <= rec_valid && rec_ready;

  always @(posedge clk) begin
    if (rec_valid && rec_ready) begin
      if (!seen_first) first_fire_cycle = cycle;
      seen_first = 1'b1;
      if (rec.eop) last_fire_cycle = cycle;
    end
  end

  function automatic logic [127:0] lane_data(int unsigned lane);
    int unsigned r;
    int unsigned b0;
    logic [127:0] d;
    r  = lane / (slot_bytes / 16);
    b0 = (lane % (slot_bytes / 16)) * 16;
    for (int unsigned b = 0; b < 16; b++) d[8*b+:8] = slot_mem[r][b0+b];
    return d;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else if (src_active) begin
      if (rec_valid && rec_fire_q) begin
        src_lane = src_lane + rec.lanes;
        if (rec.eop) src_active = 1'b0;
        rec_valid <= 1'b0;
      end
      if (src_active && !(rec_valid && !rec_fire_q) && !chance(rec_gap)) begin
        int unsigned n;
        slot_beat_t  beat;
        n = 4;
        if (n > src_total - src_lane) n = src_total - src_lane;
        beat = '0;
        for (int unsigned l = 0; l < n; l++) beat.data[128*l+:128] = lane_data(src_lane + l);
        beat.lanes = 3'(n);
        beat.eop   = (src_lane + n == src_total) && !(empty_eop && n != 0);
        rec       <= beat;
        rec_valid <= 1'b1;
      end
    end
  end

  task automatic start_source();
    @(negedge clk);
    src_lane   = 0;
    src_total  = num_records * (slot_bytes / 16);
    seen_first = 1'b0;
    src_active = 1'b1;
  endtask

  // ===========================================================================
  // Scratchpad model
  // ===========================================================================

  // Accesses are performed at acceptance, a read returns SpmLatency cycles
  // later, and one line takes one access a cycle as in a bank
  logic     [511:0] spm_mem             [SpmLines];
  spm_rsp_t         spm_pipe            [SpmLatency];
  logic             spm_pipe_valid      [SpmLatency];
  logic             spm_wr_ready_rand;
  logic             spm_rd_ready_rand;
  int unsigned      area_base;
  int unsigned      area_lines;

  assign spm_wr_req_ready = spm_wr_ready_rand;
  assign spm_rd_req_ready = spm_rd_ready_rand &&
      !(spm_wr_req_valid && spm_wr_req_ready && spm_wr_req.line == spm_rd_req.line);
  assign spm_rd_rsp       = spm_pipe[SpmLatency-1];
  assign spm_rd_rsp_valid = spm_pipe_valid[SpmLatency-1];

  always @(negedge clk) begin
    spm_wr_ready_rand <= rst_n && !chance(spm_wr_stall);
    spm_rd_ready_rand <= rst_n && !chance(spm_rd_stall);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SpmLatency; s++) spm_pipe_valid[s] <= 1'b0;
    end else begin
      if (spm_wr_req_valid && spm_wr_req_ready) begin
        if (!spm_wr_req.write || spm_wr_req.job != Job ||
            spm_wr_req.line < area_base || spm_wr_req.line >= area_base + area_lines) begin
          fail($sformatf("scratchpad write to line %0d outside the area", spm_wr_req.line));
        end
        spm_mem[spm_wr_req.line] = spm_wr_req.wdata;
      end
      for (int s = SpmLatency - 1; s > 0; s--) begin
        spm_pipe[s]       <= spm_pipe[s-1];
        spm_pipe_valid[s] <= spm_pipe_valid[s-1];
      end
      spm_pipe_valid[0] <= spm_rd_req_valid && spm_rd_req_ready;
      if (spm_rd_req_valid && spm_rd_req_ready) begin
        if (spm_rd_req.write || spm_rd_req.line < area_base ||
            spm_rd_req.line >= area_base + area_lines) begin
          fail($sformatf("scratchpad read of line %0d outside the area", spm_rd_req.line));
        end
        spm_pipe[0] <= '{rdata: spm_mem[spm_rd_req.line], corrected: 1'b0, uncorrectable: 1'b0};
      end
    end
  end

  // ===========================================================================
  // Write memory model
  // ===========================================================================

  logic        [7:0] wmem       [longint unsigned];
  int unsigned       wcount     [longint unsigned];
  wr_burst_t         aw_queue   [$];
  wr_beat_t          w_queue    [$];
  int unsigned       beat_index;
  int unsigned       aw_total;
  int unsigned       w_total;

  always @(negedge clk) begin
    wr_aw_ready <= rst_n && !chance(aw_stall);
    wr_w_ready  <= rst_n && !chance(w_stall);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      beat_index = 0;
    end else begin
      if (wr_aw_valid && wr_aw_ready) begin
        aw_total++;
        if (wr_aw.addr[5:0] != 0 || wr_aw.beats == 0 || wr_aw.beats > 16 ||
            wr_aw.addr[11:0] + 64 * wr_aw.beats > 4096 || wr_aw.job != Job ||
            wr_aw.pasid != 20'h0ABCD) begin
          fail($sformatf("bad burst at 0x%0h of %0d beats", wr_aw.addr, wr_aw.beats));
        end
        aw_queue.push_back(wr_aw);
      end
      if (wr_w_valid && wr_w_ready) begin
        w_total++;
        w_queue.push_back(wr_w);
      end
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        wr_burst_t       aw;
        wr_beat_t        w;
        longint unsigned at;
        aw = aw_queue[0];
        w  = w_queue.pop_front();
        at = aw.addr + 64 * beat_index;
        if (w.last != (beat_index == aw.beats - 1)) fail("W last out of place");
        if (w.strb == '0) fail("W beat without strobes");
        for (int unsigned b = 0; b < 64; b++) begin
          if (w.strb[b]) begin
            wmem[at+b] = w.data[8*b+:8];
            if (wcount.exists(at + b)) wcount[at+b]++;
            else wcount[at+b] = 1;
          end
        end
        beat_index++;
        if (beat_index == aw.beats) begin
          beat_index = 0;
          void'(aw_queue.pop_front());
        end
      end
    end
  end

  function automatic bit bursts_complete();
    return aw_queue.size() == 0 && w_queue.size() == 0 && beat_index == 0;
  endfunction

  task automatic clear_memory();
    wmem.delete();
    wcount.delete();
    aw_total = 0;
    w_total  = 0;
  endtask

  // Every byte written is a header or record byte, written once with its value
  task automatic check_memory(string name, int unsigned bits, bit complete);
    int unsigned     parts;
    int unsigned     fill  [1024];
    int unsigned     expected_bytes;
    int unsigned     errors_before;
    longint unsigned at;
    logic [7:0]      expect_byte;
    logic [63:0]     entry;
    errors_before  = errors;
    parts          = 1 << bits;
    expected_bytes = 0;
    for (int unsigned j = 0; j < parts; j++) fill[j] = 0;

    for (int unsigned r = 0; r < num_records; r++) begin
      at = out_base + part_offset[rec_part[r]] + longint'(fill[rec_part[r]]) * slot_bytes;
      fill[rec_part[r]]++;
      for (int unsigned b = 0; b < slot_bytes; b++) begin
        expected_bytes++;
        if (!wmem.exists(at + b)) begin
          if (complete) fail($sformatf("%s: record %0d byte %0d not written", name, r, b));
        end else begin
          if (wmem[at+b] !== slot_mem[r][b]) begin
            fail($sformatf("%s: record %0d byte %0d is %02h, expected %02h", name, r, b,
                           wmem[at+b], slot_mem[r][b]));
          end
          if (wcount[at+b] != 1) fail($sformatf("%s: record %0d written twice", name, r));
        end
      end
    end

    for (int unsigned e = 0; e < 2 * parts; e++) begin
      entry = (e < parts) ? 64'(part_count[e]) : 64'(part_offset[e-parts]);
      for (int unsigned b = 0; b < 8; b++) begin
        at          = out_base + 8 * e + b;
        expect_byte = entry[8*b+:8];
        expected_bytes++;
        if (!wmem.exists(at)) begin
          if (complete) fail($sformatf("%s: header entry %0d not written", name, e));
        end else if (wmem[at] !== expect_byte || wcount[at] != 1) begin
          fail($sformatf("%s: header entry %0d byte %0d is %02h, expected %02h", name, e, b,
                         wmem[at], expect_byte));
        end
      end
    end

    if (complete && wmem.size() != expected_bytes) begin
      fail($sformatf("%s: %0d bytes written, %0d expected", name, wmem.size(), expected_bytes));
    end
    if (!complete && wmem.size() > expected_bytes) fail($sformatf("%s: padding written", name));
    foreach (wmem[a]) begin
      if (a < out_base || a >= out_base + required) begin
        fail($sformatf("%s: byte 0x%0h written outside the region", name, a));
        break;
      end
    end
    if (errors != errors_before) $display("%s: memory check failed", name);
  endtask

  // ===========================================================================
  // Commands and done
  // ===========================================================================

  int unsigned done_count = 0;
  part_done_t  last_done;

  always @(posedge clk) begin
    if (done_valid) begin
      done_count++;
      last_done = done;
    end
  end

  function automatic part_cmd_t make_cmd(bit scatter, bit hash, int unsigned bits,
                                         int unsigned skip);
    part_cmd_t c;
    c                  = '0;
    c.job              = Job;
    c.pasid            = 20'h0ABCD;
    c.scatter          = scatter;
    c.hash             = hash;
    c.bits             = 4'(bits);
    c.hash_skip        = 6'(skip);
    c.shape.key_bytes  = 8'(key_bytes);
    c.shape.slot_bytes = 8'(slot_bytes);
    c.out_base         = out_base;
    c.area_base        = spm_line_t'(area_base);
    c.area_lines       = 16'(area_lines);
    return c;
  endfunction

  int unsigned cmd_fires = 0;
  always @(posedge clk) if (cmd_valid && cmd_ready) cmd_fires++;

  task automatic send_cmd(part_cmd_t c);
    int unsigned base;
    base = cmd_fires;
    @(negedge clk);
    cmd       <= c;
    cmd_valid <= 1'b1;
    while (cmd_fires == base) @(negedge clk);
    cmd_valid <= 1'b0;
  endtask

  task automatic wait_done(string name, int unsigned count, int unsigned limit);
    int unsigned start;
    start = cycle;
    while (done_count < count && cycle - start < limit) @(posedge clk);
    if (done_count < count) fail($sformatf("%s: no done within %0d cycles", name, limit));
  endtask

  task automatic finish_case(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // One histogram pass and one scatter pass, both checked
  task automatic run_passes(string name, bit hash, int unsigned bits, int unsigned skip,
                            output int unsigned hist_cycles, output int unsigned scatter_cycles);
    int unsigned base_done;
    plan_layout(bits);
    clear_memory();

    base_done = done_count;
    send_cmd(make_cmd(1'b0, hash, bits, skip));
    start_source();
    wait_done({name, " histogram"}, base_done + 1, 200000);
    while (src_active) @(posedge clk);
    hist_cycles = last_fire_cycle - first_fire_cycle + 1;
    if (last_done.status != StatusOk || last_done.job != Job) fail({name, ": histogram status"});
    if (last_done.records != 64'(num_records)) begin
      fail($sformatf("%s: histogram counted %0d records, expected %0d", name, last_done.records,
                     num_records));
    end
    if (last_done.required_bytes != required) begin
      fail($sformatf("%s: required %0d bytes, expected %0d", name, last_done.required_bytes,
                     required));
    end
    if (wmem.size() != 0) fail({name, ": histogram pass wrote memory"});

    send_cmd(make_cmd(1'b1, hash, bits, skip));
    start_source();
    wait_done({name, " scatter"}, base_done + 2, 400000);
    while (src_active) @(posedge clk);
    scatter_cycles = last_fire_cycle - first_fire_cycle + 1;
    if (last_done.status != StatusOk) fail({name, ": scatter status"});
    if (last_done.records != 64'(num_records)) fail({name, ": scatter record count"});
    repeat (4) @(posedge clk);
    if (!bursts_complete()) fail({name, ": burst left incomplete"});
    check_memory(name, bits, 1'b1);
  endtask

  task automatic run_case(string name, int unsigned n, int unsigned kb, keys_e kind, bit hash,
                          int unsigned bits, int unsigned skip, int unsigned lines);
    int unsigned errors_before;
    int unsigned hist_cycles;
    int unsigned scatter_cycles;
    errors_before = errors;
    area_lines    = lines;
    area_base     = $urandom_range(0, 4096);
    out_base      = 64'h0000_0040_0010_0000 + 64 * $urandom_range(0, 255);
    make_records(n, kb, kind, hash, bits, skip);
    run_passes(name, hash, bits, skip, hist_cycles, scatter_cycles);
    finish_case(name, errors_before);
  endtask

  task automatic set_stalls(int unsigned pct);
    rec_gap      = pct;
    spm_wr_stall = pct;
    spm_rd_stall = pct;
    aw_stall     = pct;
    w_stall      = pct;
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  // Section 11.1 examples, checked against the reference and then the header
  task automatic hash_examples();
    logic [7:0] keys[3][MaxKeyBytes];
    logic [63:0] expect_hash[3];
    int unsigned expect_part[3];
    int unsigned lens[3];
    int unsigned errors_before;
    int unsigned hist_cycles;
    int unsigned scatter_cycles;
    errors_before  = errors;
    expect_hash    = '{64'h8242E839C1871F46, 64'h9E3779BD8EF1B1DE, 64'h6BF4D42CEAF02D70};
    expect_part    = '{521, 632, 431};
    lens           = '{4, 8, 12};
    for (int k = 0; k < 3; k++) begin
      for (int unsigned i = 0; i < MaxKeyBytes; i++) keys[k][i] = 8'h00;
    end
    for (int unsigned i = 0; i < 4; i++) keys[0][i] = 8'(i + 1);
    keys[1][7] = 8'h01;
    for (int unsigned i = 0; i < 12; i++) keys[2][i] = 8'(i + 1);

    for (int k = 0; k < 3; k++) begin
      logic [7:0] one[3][MaxKeyBytes];
      if (ref_hash(keys[k], lens[k]) != expect_hash[k]) begin
        fail($sformatf("reference hash of example %0d is %016h", k, ref_hash(keys[k], lens[k])));
      end
      one[0] = keys[k];
      one[1] = keys[k];
      one[2] = keys[k];
      area_lines = 1024;
      area_base  = 0;
      out_base   = 64'h0000_0000_0800_0000;
      load_records(one, 1, lens[k], 1'b1, 10);
      if (rec_part[0] != expect_part[k]) fail($sformatf("example %0d partition", k));
      run_passes($sformatf("hash example %0d", k), 1'b1, 10, 0, hist_cycles, scatter_cycles);
      if (!wmem.exists(out_base + 8 * expect_part[k]) ||
          wmem[out_base+8*expect_part[k]] != 8'd1) begin
        fail($sformatf("example %0d not counted in partition %0d", k, expect_part[k]));
      end
    end
    finish_case("hash examples of section 11.1", errors_before);
  endtask

  task automatic rate_case(int unsigned bits, keys_e kind);
    int unsigned errors_before;
    int unsigned hist_cycles;
    int unsigned scatter_cycles;
    string       name;
    errors_before = errors;
    name          = $sformatf("rate p=%0d %s", bits, (kind == KeysZipf) ? "skewed" : "uniform");
    set_stalls(0);
    area_lines    = 16384;
    area_base     = 0;
    out_base      = 64'h0000_0000_2000_0000;
    make_records(MaxRecords, 8, kind, 1'b1, bits, 0);
    run_passes(name, 1'b1, bits, 0, hist_cycles, scatter_cycles);
    $display("RATE %s, 16-byte records: histogram %0.2f records/cycle, scatter %0.2f records/cycle",
             name, real'(num_records) / real'(hist_cycles),
             real'(num_records) / real'(scatter_cycles));
    if (kind == KeysRandom && real'(num_records) / real'(scatter_cycles) < 3.6) begin
      fail($sformatf("%s: scatter below 3.6 records a cycle", name));
    end
    finish_case(name, errors_before);
  endtask

  // One burst of staging a partition, as the scheduler gives at p = 10, with
  // W refused in 5 percent of cycles. The rate is reported, not checked.
  task automatic single_burst_case();
    int unsigned errors_before;
    int unsigned hist_cycles;
    int unsigned scatter_cycles;
    string       name;
    errors_before = errors;
    name          = "rate p=4 uniform, one burst a partition";
    set_stalls(0);
    w_stall    = 5;
    area_lines = 256;
    area_base  = 0;
    out_base   = 64'h0000_0000_2000_0000;
    make_records(MaxRecords, 8, KeysRandom, 1'b1, 4, 0);
    run_passes(name, 1'b1, 4, 0, hist_cycles, scatter_cycles);
    $display("RATE %s, 16-byte records: scatter %0.2f records/cycle", name,
             real'(num_records) / real'(scatter_cycles));
    finish_case(name, errors_before);
  endtask

  // A kill in mid-scatter ends the pass with every issued burst complete
  task automatic kill_case(string name, int unsigned delay);
    int unsigned errors_before;
    int unsigned base_done;
    int unsigned hist_cycles;
    int unsigned scatter_cycles;
    errors_before = errors;
    set_stalls(20);
    area_lines = 256;
    area_base  = 128;
    out_base   = 64'h0000_0000_0300_0040;
    make_records(3000, 8, KeysRandom, 1'b1, 4, 0);
    plan_layout(4);
    clear_memory();
    base_done = done_count;
    send_cmd(make_cmd(1'b0, 1'b1, 4, 0));
    start_source();
    wait_done({name, " histogram"}, base_done + 1, 100000);
    while (src_active) @(posedge clk);

    send_cmd(make_cmd(1'b1, 1'b1, 4, 0));
    start_source();
    repeat (delay) @(posedge clk);
    @(negedge clk);
    job_kill[Job] <= 1'b1;
    wait_done({name, " kill"}, base_done + 2, 20000);
    if (last_done.status != StatusAborted) fail({name, ": kill did not abort"});
    repeat (2) @(posedge clk);
    if (!bursts_complete()) fail({name, ": a burst was left without all its beats"});
    if (wr_aw_valid || wr_w_valid || spm_rd_req_valid || spm_wr_req_valid) begin
      fail({name, ": requests after the kill ended"});
    end
    check_memory(name, 4, 1'b0);
    while (src_active) @(posedge clk);
    repeat (10) @(posedge clk);
    @(negedge clk);
    job_kill[Job] <= 1'b0;
    repeat (2) @(posedge clk);
    if (done_count != base_done + 2) fail({name, ": done repeated"});

    set_stalls(10);
    make_records(800, 24, KeysRandom, 1'b1, 4, 0);
    run_passes({name, " recovery"}, 1'b1, 4, 0, hist_cycles, scatter_cycles);
    finish_case(name, errors_before);
  endtask

  // A reset in mid-pass, then a command waiting at the end of reset
  task automatic reset_case(string name, int unsigned delay, bit in_scatter);
    int unsigned base;
    int unsigned errors_before;
    int unsigned base_done;
    int unsigned hist_cycles;
    int unsigned scatter_cycles;
    errors_before = errors;
    set_stalls(15);
    area_lines = 1024;
    area_base  = 0;
    out_base   = 64'h0000_0000_0500_0000;
    make_records(2000, 16, KeysRandom, 1'b1, 6, 0);
    plan_layout(6);
    clear_memory();
    base_done = done_count;
    send_cmd(make_cmd(1'b0, 1'b1, 6, 0));
    start_source();
    if (in_scatter) begin
      wait_done({name, " histogram"}, base_done + 1, 100000);
      while (src_active) @(posedge clk);
      send_cmd(make_cmd(1'b1, 1'b1, 6, 0));
      start_source();
    end
    repeat (delay) @(posedge clk);

    @(negedge clk);
    rst_n      <= 1'b0;
    src_active = 1'b0;
    make_records(1500, 12, KeysRandom, 1'b0, 7, 0);
    cmd        <= make_cmd(1'b0, 1'b0, 7, 0);
    cmd_valid  <= 1'b1;
    base_done = done_count;
    repeat (4) begin
      @(negedge clk);
      if (cmd_ready || rec_ready) fail({name, ": a port is ready in reset"});
    end
    base = cmd_fires;
    rst_n <= 1'b1;
    while (cmd_fires == base) @(negedge clk);
    cmd_valid <= 1'b0;
    if (cmd_fires != base + 1) fail({name, ": command taken twice"});
    if (done_count != base_done) fail({name, ": done from the pass before reset"});

    // The command taken at the end of reset runs as a whole partition
    plan_layout(7);
    clear_memory();
    area_lines = 512;
    start_source();
    wait_done({name, " histogram after reset"}, base_done + 1, 100000);
    while (src_active) @(posedge clk);
    if (last_done.records != 64'(num_records) || last_done.required_bytes != required) begin
      fail({name, ": histogram after reset"});
    end
    send_cmd(make_cmd(1'b1, 1'b0, 7, 0));
    start_source();
    wait_done({name, " scatter after reset"}, base_done + 2, 200000);
    while (src_active) @(posedge clk);
    repeat (4) @(posedge clk);
    if (!bursts_complete()) fail({name, ": burst left incomplete"});
    check_memory(name, 7, 1'b1);
    finish_case(name, errors_before);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cmd       = '0;
    cmd_valid = 1'b0;
    job_kill  = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    hash_examples();

    set_stalls(0);
    run_case("radix p=0", 300, 8, KeysRandom, 1'b0, 0, 0, 64);
    run_case("radix p=1", 500, 8, KeysRandom, 1'b0, 1, 0, 64);
    run_case("radix p=4 sorted keys", 1500, 8, KeysSorted, 1'b0, 4, 0, 256);
    run_case("radix p=10", 3000, 8, KeysRandom, 1'b0, 10, 0, 2048);
    run_case("hash p=0", 300, 8, KeysRandom, 1'b1, 0, 0, 16);
    run_case("hash p=1", 700, 8, KeysRandom, 1'b1, 1, 0, 32);
    run_case("hash p=4", 2000, 8, KeysRandom, 1'b1, 4, 0, 256);
    run_case("hash p=10", 4000, 8, KeysRandom, 1'b1, 10, 0, 1024);
    run_case("all keys in one partition", 2500, 8, KeysSame, 1'b1, 10, 0, 1024);
    run_case("few keys, long runs", 2500, 16, KeysFew, 1'b1, 4, 0, 256);
    run_case("empty input", 0, 8, KeysRandom, 1'b1, 4, 0, 256);
    run_case("second level, hash_skip 10", 2000, 8, KeysRandom, 1'b1, 6, 10, 1024);
    run_case("second level, hash_skip 54", 1000, 20, KeysRandom, 1'b1, 10, 54, 1024);
    run_case("second level, hash_skip 44", 1000, 8, KeysRandom, 1'b1, 10, 44, 1024);

    run_case("slot 16, key 4", 1500, 4, KeysRandom, 1'b1, 5, 0, 512);
    run_case("slot 32, key 12", 1500, 12, KeysRandom, 1'b1, 5, 0, 512);
    run_case("slot 32, key 24", 1500, 24, KeysRandom, 1'b1, 3, 0, 64);
    run_case("slot 48, key 40", 1200, 40, KeysRandom, 1'b1, 4, 0, 256);
    run_case("slot 64, key 56", 1200, 56, KeysRandom, 1'b0, 4, 0, 128);
    run_case("slot 80, key 68", 1200, 68, KeysRandom, 1'b1, 4, 0, 256);
    run_case("slot 80, key 65, one partition", 1200, 65, KeysSame, 1'b1, 2, 0, 64);
    empty_eop = 1'b1;
    run_case("slot 48, empty end beat", 700, 33, KeysRandom, 1'b1, 2, 0, 16);
    empty_eop = 1'b0;

    set_stalls(30);
    run_case("backpressure, slot 16, p=10", 3000, 8, KeysRandom, 1'b1, 10, 0, 1024);
    run_case("backpressure, slot 80, p=4", 1500, 68, KeysRandom, 1'b1, 4, 0, 64);
    run_case("backpressure, one partition, slot 64", 1500, 50, KeysSame, 1'b1, 4, 0, 256);
    set_stalls(60);
    run_case("heavy backpressure, slot 32, p=7", 1500, 20, KeysRandom, 1'b1, 7, 0, 2048);

    kill_case("kill early in scatter", 40);
    kill_case("kill late in scatter", 900);
    reset_case("reset in histogram", 300, 1'b0);
    reset_case("reset in scatter", 500, 1'b1);

    for (int unsigned bits = 10; bits >= 1; bits--) rate_case(bits, KeysRandom);
    rate_case(10, KeysZipf);
    rate_case(4, KeysZipf);
    rate_case(1, KeysZipf);
    single_burst_case();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0) $fatal(1, "opw_part unit tests failed");
    $finish;
  end

  initial begin
    #20000000;
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "opw_part unit tests timed out");
  end

endmodule
