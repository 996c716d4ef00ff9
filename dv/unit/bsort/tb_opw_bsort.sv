// =============================================================================
// tb_opw_bsort.sv : Unit testbench of the bitonic run generator
// =============================================================================

module tb_opw_bsort;
  import opw_pkg::*;

  localparam opw_cfg_t Cfg = OpwDefaultCfg;
  localparam int unsigned MaxSlot = 80;
  localparam int unsigned GroupBase = 4096;
  localparam int unsigned HalfRecords = 1024;
  localparam int unsigned GroupSize = 32;
  localparam int unsigned StoreRows = 128;
  localparam longint WatchdogCycles = 200000;

  typedef logic [MaxSlot*8-1:0] slot_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  bsort_cmd_t   cmd;
  logic         cmd_valid;
  logic         cmd_ready;
  engine_done_t done;
  logic         done_valid;
  slot_beat_t   rec;
  logic         rec_valid;
  logic         rec_ready;
  spm_req_t     spm_req;
  logic         spm_req_valid;
  logic         spm_req_ready;
  set_token_t   half;
  logic         half_valid;
  logic         half_ready;
  logic         half_free;
  job_mask_t    job_kill;

  opw_bsort #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_sync_ni    (rst_n),
      .cmd_i          (cmd),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .done_o         (done),
      .done_valid_o   (done_valid),
      .rec_i          (rec),
      .rec_valid_i    (rec_valid),
      .rec_ready_o    (rec_ready),
      .spm_req_o      (spm_req),
      .spm_req_valid_o(spm_req_valid),
      .spm_req_ready_i(spm_req_ready),
      .half_o         (half),
      .half_valid_o   (half_valid),
      .half_ready_i   (half_ready),
      .half_free_i    (half_free),
      .job_kill_next_i(job_kill)
  );

  // ===========================================================================
  // Scratchpad model and cycle count
  // ===========================================================================

  beat_t  spm_image               [int unsigned];
  longint cycle = 0;
  int     errors = 0;
  int     spm_ready_chance = 100;
  int     half_ready_chance = 100;
  int     free_delay_max = 0;
  int     rec_gap_chance = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("  error at cycle %0d: %s", cycle, text);
  endfunction

  // An area half belongs to merge0 from its token to its free
  bit          area_held  [2];
  int unsigned token_area;
  int unsigned free_area;
  int unsigned area_lines;

  function automatic void area_reset();
    area_held  = '{0, 0};
    token_area = 0;
    free_area  = 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && spm_req_valid && spm_req_ready) begin
      if (!spm_req.write) fail("read request on the write port");
      if (area_held[int'(spm_req.line>=GroupBase+area_lines)]) begin
        fail($sformatf("line %0d written while merge0 holds its half", spm_req.line));
      end
      spm_image[spm_req.line] = spm_req.wdata;
    end
    if (rst_n && half_free) begin
      area_held[free_area] = 1'b0;
      free_area            = 1 - free_area;
    end
    if (rst_n && half_valid && half_ready) begin
      area_held[token_area] = 1'b1;
      token_area            = 1 - token_area;
    end
    if (!rst_n && (rec_ready || spm_req_valid || half_valid || cmd_ready || done_valid)) begin
      if (cycle > 2) fail("port active in reset");
    end
  end

  always @(negedge clk) begin
    spm_req_ready <= ($urandom_range(99) < spm_ready_chance);
    half_ready    <= ($urandom_range(99) < half_ready_chance);
  end

  // ===========================================================================
  // Reference
  // ===========================================================================

  int unsigned key_bytes;
  int unsigned slot_bytes;
  int unsigned lanes;
  slot_t       records     [$];
  slot_t       expected    [$];  // sorted groups, in write order
  set_token_t  tokens      [$];
  int unsigned token_groups[$];

  function automatic int unsigned round_up(int unsigned value, int unsigned step);
    return (value + step - 1) / step * step;
  endfunction

  // Key bytes compare in memory order, byte 0 first
  function automatic bit key_less(slot_t a, slot_t b);
    for (int i = 0; i < key_bytes; i++) begin
      if (a[i*8+:8] != b[i*8+:8]) return a[i*8+:8] < b[i*8+:8];
    end
    return 1'b0;
  endfunction

  // Insertion sort moves a record only past strictly greater keys, so it is stable
  function automatic void sort_group(int unsigned first, int unsigned count);
    slot_t group[$];
    for (int i = 0; i < count; i++) begin
      slot_t value = records[first+i];
      int position = group.size();
      while (position > 0 && key_less(value, group[position-1])) position--;
      group.insert(position, value);
    end
    foreach (group[i]) expected.push_back(group[i]);
  endfunction

  function automatic void build_reference(int unsigned run_records);
    int unsigned index = 0;
    expected.delete();
    tokens.delete();
    token_groups.delete();
    if (records.size() == 0) begin
      tokens.push_back('{records: 0, run_last: 1'b1, pass_last: 1'b1});
      token_groups.push_back(0);
      return;
    end
    while (index < records.size()) begin
      int unsigned run_left = run_records - (index % run_records);
      int unsigned in_half = HalfRecords;
      int unsigned groups = 0;
      set_token_t  token;
      if (run_left < in_half) in_half = run_left;
      if (records.size() - index < in_half) in_half = records.size() - index;
      for (int unsigned g = 0; g < in_half; g += GroupSize) begin
        sort_group(index + g, (in_half - g < GroupSize) ? in_half - g : GroupSize);
        groups++;
      end
      index += in_half;
      token.records   = 16'(in_half);
      token.run_last  = (index % run_records == 0) || (index == records.size());
      token.pass_last = (index == records.size());
      tokens.push_back(token);
      token_groups.push_back(groups);
    end
  endfunction

  // Key bytes, zero padding, then the row ID in the last eight bytes
  function automatic slot_t make_record(int unsigned row, int unsigned mode);
    slot_t value = '0;
    for (int i = 0; i < key_bytes; i++) begin
      case (mode)
        0: value[i*8+:8] = 8'($urandom);
        1: value[i*8+:8] = 8'h5A;
        2: value[i*8+:8] = 8'($urandom_range(1));
        3: value[i*8+:8] = (i == key_bytes - 1) ? 8'($urandom_range(2)) : 8'hC3;
        4: value[i*8+:8] = (i < 8) ? 8'($urandom_range(1)) : 8'($urandom);
        // every fourth row shares a prefix and differs later, every fourth
        // row is one whole key, and the rest have prefixes of their own
        5: begin
          case (row % 4)
            0: value[i*8+:8] = (i < 8) ? 8'h70 : 8'h61 + 8'($urandom_range(1));
            1: value[i*8+:8] = 8'h70;
            default: value[i*8+:8] = 8'($urandom);
          endcase
        end
        default: value[i*8+:8] = (i < 32) ? 8'h61 : 8'h61 + 8'($urandom_range(7));
      endcase
    end
    value[(slot_bytes-8)*8+:64] = 64'(row) ^ 64'hA5A5_0000_0000_0000;
    return value;
  endfunction

  // ===========================================================================
  // Input driver
  // ===========================================================================

  logic drive_empty_eop;
  logic stop_driver = 1'b0;

  task automatic drive_records();
    int unsigned total_lanes = records.size() * lanes;
    int unsigned lane = 0;
    while (1) begin
      slot_beat_t  beat = '0;
      int unsigned count = 0;
      while (count < 4 && lane < total_lanes) begin
        int unsigned r = lane / lanes;
        int unsigned part = lane % lanes;
        beat.data[count*128+:128] = records[r][part*128+:128];
        count++;
        lane++;
      end
      beat.lanes = 3'(count);
      beat.eop   = (lane == total_lanes) && !(drive_empty_eop && count != 0);
      beat.eos   = beat.eop;
      while ($urandom_range(
          99
      ) < rec_gap_chance) begin
        @(negedge clk);
        rec_valid = 1'b0;
      end
      @(negedge clk);
      rec       = beat;
      rec_valid = 1'b1;
      do @(posedge clk); while (!rec_ready);
      if (beat.eop || stop_driver) break;
    end
    @(negedge clk);
    rec_valid = 1'b0;
  endtask

  // ===========================================================================
  // Merge0 model
  // ===========================================================================

  int unsigned tokens_seen;
  int unsigned group_lines;

  task automatic check_half(set_token_t token, int unsigned number);
    int unsigned base = GroupBase + (number % 2) * group_lines;
    set_token_t  want;
    if (number >= tokens.size()) begin
      fail("token beyond the end of the pass");
      return;
    end
    want = tokens[number];
    if (token != want) begin
      fail($sformatf(
           "token %0d: records %0d run %0d pass %0d, expected %0d %0d %0d",
           number,
           token.records,
           token.run_last,
           token.pass_last,
           want.records,
           want.run_last,
           want.pass_last
           ));
    end
    for (int g = 0; g < token_groups[number]; g++) begin
      int unsigned count = (want.records - g * GroupSize < GroupSize) ?
          want.records - g * GroupSize : GroupSize;
      int unsigned first = 0;
      for (int k = 0; k < number; k++) first += tokens[k].records;
      first += g * GroupSize;
      for (int r = 0; r < count; r++) begin
        slot_t got = '0;
        for (int part = 0; part < lanes; part++) begin
          int unsigned lane = r * lanes + part;
          int unsigned line = base + g * (slot_bytes / 2) + lane / 4;
          if (!spm_image.exists(line)) begin
            fail($sformatf("half %0d group %0d: line %0d not written", number, g, line));
            return;
          end
          got[part*128+:128] = spm_image[line][(lane%4)*128+:128];
        end
        if (got != expected[first+r]) begin
          fail($sformatf("half %0d group %0d record %0d out of order", number, g, r));
        end
      end
    end
  endtask

  // Frees still waiting when the block is reset belong to the old epoch and are dropped
  int unsigned pending_frees = 0;
  int unsigned free_epoch = 0;

  // With merge_cycles set, merge0 merges its halves one at a time, each in
  // merge_cycles, starting merge_latency cycles after its token. A half is
  // freed merge_slack cycles before its merge ends, when its last line has
  // been read into the leaf queues.
  int          merge_cycles = 0;
  int          merge_latency = 0;
  int          merge_slack = 0;
  longint      merge_busy_until = 0;

  task automatic merge0_model();
    while (1) begin
      @(posedge clk);
      if (half_valid && half_ready) begin
        set_token_t  token = half;
        int unsigned number = tokens_seen;
        int unsigned epoch = free_epoch;
        int unsigned delay = $urandom_range(free_delay_max);
        tokens_seen++;
        check_half(token, number);
        if (merge_cycles != 0) begin
          if (merge_busy_until < cycle + merge_latency) merge_busy_until = cycle + merge_latency;
          merge_busy_until += merge_cycles;
          delay = int'(merge_busy_until - cycle) - merge_slack;
        end
        fork
          begin
            repeat (delay) @(posedge clk);
            if (epoch == free_epoch) pending_frees++;
          end
        join_none
      end
      @(negedge clk);
      half_free = (pending_frees != 0) && rst_n;
      if (half_free) pending_frees--;
    end
  endtask

  // ===========================================================================
  // Pass runner
  // ===========================================================================

  int  passed = 0;
  int  failed = 0;
  real last_rate;

  task automatic run_pass(int unsigned count, int unsigned key, int unsigned mode,
                          int unsigned run_records, job_id_t job);
    longint start_cycle;
    longint end_cycle;
    key_bytes   = key;
    slot_bytes  = round_up(round_up(key, 8) + 8, 16);
    lanes       = slot_bytes / 16;
    group_lines = HalfRecords * slot_bytes / 64;
    records.delete();
    spm_image.delete();
    for (int i = 0; i < count; i++) records.push_back(make_record(i, mode));
    build_reference(run_records);
    tokens_seen = 0;
    area_lines  = group_lines;
    area_reset();

    @(negedge clk);
    cmd                  = '0;
    cmd.job              = job;
    cmd.shape.key_bytes  = 8'(key_bytes);
    cmd.shape.slot_bytes = 8'(slot_bytes);
    cmd.row_count        = 64'(count);
    cmd.run_records      = 32'(run_records);
    cmd.group_base       = spm_line_t'(GroupBase);
    cmd.group_lines      = 16'(group_lines);
    cmd_valid            = 1'b1;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid   = 1'b0;

    start_cycle = cycle;
    fork
      drive_records();
      begin
        do @(posedge clk); while (!done_valid);
        end_cycle = cycle;
        if (done.status != StatusOk) fail("done status");
        if (done.job != job) fail("done job");
      end
    join
    idle(free_delay_max + 4);
    if (tokens_seen != tokens.size()) begin
      fail($sformatf("%0d tokens of %0d", tokens_seen, tokens.size()));
    end
    last_rate = real'(count) / real'(end_cycle - start_cycle);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic report(string name, int errors_at_start);
    if (errors == errors_at_start) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_at_start);
    end
  endtask

  task automatic stress(int on);
    spm_ready_chance  = on ? 70 : 100;
    half_ready_chance = on ? 50 : 100;
    free_delay_max    = on ? 300 : 0;
    rec_gap_chance    = on ? 30 : 0;
  endtask

  // ===========================================================================
  // Stage counts
  // ===========================================================================

  // Cycles in which a stage holds work and cannot pass it on, by cause
  typedef enum int {
    HoldInStore,
    HoldInGroups,
    HoldInStage,
    HoldInRunEnd,
    HoldIssueCredit,
    HoldIssueReentry,
    HoldOutPerm,
    HoldOutSpace,
    HoldOutToken,
    HoldWriteArea,
    HoldWriteRefused,
    HoldWriteEmpty,
    HoldCauses
  } hold_e;

  localparam string HoldName[HoldCauses] = '{
      "input, lane store full",
      "input, group queue full",
      "input, staging half busy",
      "input, run end wait",
      "issue, no group credit",
      "issue, re-entry slot",
      "writer, no order",
      "writer, no line space",
      "writer, token busy",
      "writes, area held",
      "writes, bank refused",
      "writes, no line"
  };

  longint hold_count      [HoldCauses];
  longint count_cycles;
  bit     count_on = 1'b0;

  always @(posedge clk) begin
    if (count_on && rst_n) begin
      count_cycles++;
      if (rec_valid && !rec_ready) begin
        if (!(dut.u_in.store_used_q < StoreRows)) hold_count[HoldInStore]++;
        else if (!dut.u_in.group_in_ready) hold_count[HoldInGroups]++;
        else if (dut.u_in.stage_busy_q[dut.u_in.stage_half]) hold_count[HoldInStage]++;
        else hold_count[HoldInRunEnd]++;
      end
      if (dut.u_issue.stage_valid_i && !dut.u_issue.stage_issue_o) begin
        if (dut.u_issue.even_issue || dut.u_issue.odd_issue_q) hold_count[HoldIssueReentry]++;
        else hold_count[HoldIssueCredit]++;
      end
      if (dut.u_out.group_valid_i && !dut.u_out.marker && !dut.u_out.issue) begin
        if (!dut.u_out.perm_valid_i) hold_count[HoldOutPerm]++;
        else if (!dut.u_out.out_space) hold_count[HoldOutSpace]++;
        else hold_count[HoldOutToken]++;
      end
      if (dut.u_out.out_valid && !dut.u_out.out_open) hold_count[HoldWriteArea]++;
      else if (spm_req_valid && !spm_req_ready) hold_count[HoldWriteRefused]++;
      else if (!spm_req_valid) hold_count[HoldWriteEmpty]++;
    end
  end

  task automatic count_start();
    foreach (hold_count[i]) hold_count[i] = 0;
    count_cycles = 0;
    count_on     = 1'b1;
  endtask

  task automatic count_report();
    count_on = 1'b0;
    $display("  stage holds in %0d cycles:", count_cycles);
    foreach (hold_count[i]) $display("    %-26s %8d", HoldName[i], hold_count[i]);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_case(string name, int unsigned count, int unsigned key, int unsigned mode,
                           int unsigned run_records, int stressed, logic empty_eop);
    int errors_at_start = errors;
    stress(stressed);
    drive_empty_eop = empty_eop;
    run_pass(count, key, mode, run_records, job_id_t'($urandom));
    report(name, errors_at_start);
  endtask

  task automatic test_bsort_rate();
    int errors_at_start = errors;
    stress(0);
    drive_empty_eop = 1'b0;
    run_pass(16384, 8, 0, 32768, 4'd3);
    $display("  run generation rate %0.2f records a cycle (16-byte records)", last_rate);
    if (last_rate < 3.4) fail("below 3.4 records a cycle");
    report("test_bsort_rate", errors_at_start);
  endtask

  // Top-level traffic: four records a cycle in, the scratchpad bank refusing
  // a write in 3 percent of cycles, and merge0 holding each area until it has
  // merged it
  task automatic test_bsort_traffic_rate(string name, int merge_rate_x100);
    int errors_at_start = errors;
    stress(0);
    spm_ready_chance = 97;
    drive_empty_eop  = 1'b0;
    if (merge_rate_x100 != 0) begin
      merge_cycles     = 1024 * 100 / merge_rate_x100;
      merge_latency    = 40;
      merge_slack      = 24;
      merge_busy_until = 0;
    end
    count_start();
    run_pass(32768, 8, 0, 32768, 4'd3);
    count_report();
    merge_cycles = 0;
    $display("  %s: %0.2f records a cycle (16-byte records)", name, last_rate);
    if (last_rate < 3.4) fail("below 3.4 records a cycle");
    report(name, errors_at_start);
  endtask

  // Wide slots have no rate target of their own, so the figure is printed only
  task automatic test_bsort_wide_rate(string name, int unsigned key, int unsigned mode);
    int errors_at_start = errors;
    stress(0);
    drive_empty_eop = 1'b0;
    run_pass(2048, key, mode, 32768, 4'd7);
    $display("  %s: %0.2f records a cycle (%0d-byte slots)", name, last_rate, slot_bytes);
    report(name, errors_at_start);
  endtask

  task automatic test_bsort_kill(string name, int unsigned key, int unsigned mode);
    int errors_at_start = errors;
    int unsigned tokens_at_kill = 0;
    stress(1);
    key_bytes   = key;
    slot_bytes  = round_up(round_up(key, 8) + 8, 16);
    lanes       = slot_bytes / 16;
    group_lines = HalfRecords * slot_bytes / 64;
    area_lines  = group_lines;
    area_reset();
    records.delete();
    for (int i = 0; i < 3000; i++) records.push_back(make_record(i, mode));
    @(negedge clk);
    cmd                  = '0;
    cmd.job              = 4'd9;
    cmd.shape.key_bytes  = 8'(key_bytes);
    cmd.shape.slot_bytes = 8'(slot_bytes);
    cmd.run_records      = 32'd32768;
    cmd.group_base       = spm_line_t'(GroupBase);
    cmd.group_lines      = 16'(group_lines);
    cmd_valid            = 1'b1;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid       = 1'b0;
    drive_empty_eop = 1'b0;
    spm_image.delete();
    build_reference(32768);
    tokens_seen = 0;
    fork
      drive_records();
      begin
        idle(400);
        @(negedge clk);
        job_kill[9] = 1'b1;
        free_epoch++;
        pending_frees = 0;
        area_reset();
        do @(posedge clk); while (!done_valid);
        if (done.status != StatusAborted) fail("kill not reported");
        tokens_at_kill = tokens_seen;
        stop_driver    = 1'b1;
      end
    join
    idle(50);
    @(negedge clk);
    job_kill[9] = 1'b0;
    stop_driver = 1'b0;
    idle(free_delay_max + 4);
    if (tokens_seen != tokens_at_kill) fail("token after kill");
    report(name, errors_at_start);
  endtask

  task automatic test_bsort_reset_mid();
    int errors_at_start = errors;
    stress(0);
    fork
      begin
        drive_empty_eop = 1'b0;
        key_bytes       = 20;
        run_pass(5000, 20, 4, 32768, 4'd5);
      end
      begin
        idle(300 + $urandom_range(200));
        #3 rst_n = 1'b0;
      end
    join_any
    disable fork;
    @(negedge clk);
    rec_valid = 1'b0;
    cmd_valid = 1'b0;
    half_free = 1'b0;
    idle(4);
    @(negedge clk);
    free_epoch++;
    pending_frees = 0;
    area_reset();
    rst_n = 1'b1;
    fork
      merge0_model();
    join_none
    stress(1);
    run_pass(2000, 8, 0, 1024, 4'd6);
    report("test_bsort_reset_mid", errors_at_start);
  endtask

  initial begin
    cmd             = '0;
    cmd_valid       = 1'b0;
    rec             = '0;
    rec_valid       = 1'b0;
    half_free       = 1'b0;
    job_kill        = '0;
    drive_empty_eop = 1'b0;
    #1 rst_n = 1'b0;
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
    fork
      merge0_model();
    join_none
    idle(2);

    test_case("test_bsort_random_k8", 5000, 8, 0, 2048, 0, 1'b0);
    test_case("test_bsort_random_k8_stalls", 5000, 8, 0, 2048, 1, 1'b0);
    test_case("test_bsort_equal_k8", 3000, 8, 1, 1024, 1, 1'b0);
    test_case("test_bsort_few_k4", 2500, 4, 2, 32768, 1, 1'b0);
    test_case("test_bsort_prefix_ties_k20", 2500, 20, 4, 1024, 1, 1'b0);
    test_case("test_bsort_tail_ties_k40", 1500, 40, 3, 32768, 1, 1'b0);
    test_case("test_bsort_equal_k64", 700, 64, 1, 32768, 1, 1'b0);
    test_case("test_bsort_tail_ties_k68", 700, 68, 3, 1024, 1, 1'b0);
    test_case("test_bsort_random_k12", 1200, 12, 0, 32768, 1, 1'b0);
    test_case("test_bsort_short_runs", 1000, 8, 0, 64, 1, 1'b0);
    test_case("test_bsort_short_runs_k24", 700, 24, 2, 96, 1, 1'b1);
    test_case("test_bsort_prefix_ties_k64", 900, 64, 4, 32768, 1, 1'b0);
    test_case("test_bsort_zero_rows", 0, 8, 0, 32768, 1, 1'b0);
    test_case("test_bsort_single_row", 1, 24, 0, 32768, 1, 1'b0);
    test_case("test_bsort_half_then_empty_eop", 2048, 8, 0, 1024, 1, 1'b1);
    test_case("test_bsort_short_group_empty_eop", 1000, 8, 0, 32768, 1, 1'b1);
    test_bsort_kill("test_bsort_kill_then_pass", 8, 0);
    test_case("test_bsort_after_kill_k8", 600, 8, 0, 32768, 1, 1'b0);
    test_bsort_kill("test_bsort_kill_in_tie_rounds", 64, 1);
    test_case("test_bsort_after_kill", 600, 16, 2, 32768, 1, 1'b0);
    test_bsort_reset_mid();
    test_bsort_rate();
    test_bsort_traffic_rate("test_bsort_rate_refusals", 0);
    test_bsort_traffic_rate("test_bsort_rate_merge0_paced", 390);
    test_bsort_wide_rate("test_bsort_rate_k20", 20, 0);
    test_bsort_wide_rate("test_bsort_rate_k64", 64, 0);
    test_bsort_wide_rate("test_bsort_rate_k64_equal", 64, 1);
    test_case("test_bsort_mixed_prefix_k64", 900, 64, 5, 32768, 1, 1'b0);
    test_case("test_bsort_mixed_prefix_k20", 1500, 20, 5, 1024, 1, 1'b0);
    test_bsort_wide_rate("test_bsort_rate_k64_mixed", 64, 5);
    test_bsort_wide_rate("test_bsort_rate_k64_prefix32", 64, 6);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  initial begin
    while (cycle < WatchdogCycles * 10) @(posedge clk);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
