  // =============================================================================
  // opw_tests_system.svh : Counters, error log, random mix and scan rates
  // =============================================================================

  // =============================================================================
  // Counters and interrupt
  // =============================================================================

  // PERF_CYCLES must lie between the two handshake windows of clear and read
  task check_cycles(input longint clear_first, input longint clear_last);
    logic   [31:0] high;
    logic   [31:0] low;
    logic   [31:0] high_again;
    longint        read_first;
    longint        value;
    read_first = vif.cycle;
    reg_read(RegPerfCyclesHi, high);
    reg_read(RegPerfCyclesLo, low);
    reg_read(RegPerfCyclesHi, high_again);
    if (high != high_again) begin
      reg_read(RegPerfCyclesLo, low);
      high = high_again;
    end
    value = {high, low};

    // Two cycles of slack either way, because the spec leaves the exact edge free
    if (value < read_first - clear_last - 2 || value > vif.cycle - clear_first + 2)
      fail($sformatf("PERF_CYCLES %0d outside %0d to %0d", value, read_first - clear_last,
                     vif.cycle - clear_first));
  endtask

  task expect_register(input string name, input logic [15:0] addr, input longint expected);
    logic [31:0] value;
    reg_read(addr, value);
    expect_equal(name, value, expected[31:0]);
  endtask

  task test_counters_irq();
    logic [15:0] perf_registers[5] = '{
        RegPerfDoorbells,
        RegPerfLaunched,
        RegPerfRdBeats,
        RegPerfWrBeats,
        RegPerfCyclesHi
    };
    job_t        job        [3];
    longint      barrier;
    longint      clear_first;
    longint      clear_last;
    longint      read_beats;
    longint      write_beats;
    logic [31:0] value;
    int          index;
    setup_queues(2, 4, 1);
    reg_write(RegIrqEnable, 32'h3);

    // The testbench has no means to flip a scratchpad bit, so the ECC
    // counters and their causes are only checked to stay at zero.
    expect_register("ECC_CORRECTED", RegEccCorrected, 0);
    expect_register("ECC_UNCORRECTABLE", RegEccUncorrectable, 0);

    // Any write clears all seven
    wait_quiet();
    reg_write(RegPerfRetired, 32'h1234);
    clear_first = write_handshake_cycle;
    clear_last  = vif.cycle;
    read_beats  = tb_beats(0);
    write_beats = tb_beats(1);
    expect_register("PERF_DOORBELLS after a clear", RegPerfDoorbells, 0);
    expect_register("PERF_LAUNCHED after a clear", RegPerfLaunched, 0);
    check_cycles(clear_first, clear_last);

    // Three sorts, a barrier, a stale doorbell and a dropped one
    new_completion(1, barrier);
    sort_case("sort_random_small", 0, -1, 0, job[0], index);
    wait_cycles(64);
    reg_read(RegStatus, value);
    expect_equal("STATUS.BUSY with a sort in flight", value[0], 1);
    sort_case("sort_single_row", 0, -1, 0, job[1], index);
    sort_case("sort_empty", 0, -1, 0, job[2], index);
    submit(1, barrier_packet(
           PktBarrierAnd, 0, job[0].completion, job[1].completion, job[2].completion, 0, 0, barrier),
           1, index);
    ring_doorbell(0, 1);
    expect_register("IRQ_STATUS before any error", RegIrqStatus, 0);
    expect_equal("irq_o before any error", vif.irq, 0);
    ring_doorbell(2, 1);
    wait_cycles(4);
    expect_register("ERRLOG_COUNT 4 cycles after a dropped doorbell", RegErrlogCount, 1);
    for (int i = 0; i < 3; i++) expect_signal(0, job[i], 0);
    expect_value(1, barrier, 0);
    wait_quiet();
    expect_register("STATUS.BUSY when idle", RegStatus, 0);
    expect_register("PERF_DOORBELLS", RegPerfDoorbells, 6);
    expect_register("PERF_LAUNCHED", RegPerfLaunched, 4);
    expect_register("PERF_RETIRED", RegPerfRetired, 4);
    expect_register("PERF_RD_BEATS", RegPerfRdBeats, tb_beats(0) - read_beats);
    expect_register("PERF_WR_BEATS", RegPerfWrBeats, tb_beats(1) - write_beats);
    check_cycles(clear_first, clear_last);
    $display("counted %0d read and %0d write beats", tb_beats(0) - read_beats,
             tb_beats(1) - write_beats);

    // ERRLOG cause, masked by IRQ_ENABLE, cleared by W1C
    expect_register("IRQ_STATUS after a logged error", RegIrqStatus, 32'h1);
    expect_equal("irq_o after a logged error", vif.irq, 1);
    reg_write(RegIrqEnable, 32'h4);
    wait_cycles(2);
    expect_equal("irq_o with ERRLOG masked", vif.irq, 0);
    reg_write(RegIrqEnable, 32'h3);
    wait_cycles(2);
    expect_equal("irq_o with ERRLOG enabled again", vif.irq, 1);
    reg_write(RegIrqStatus, 32'h1);
    wait_cycles(2);
    expect_register("IRQ_STATUS after W1C", RegIrqStatus, 0);
    expect_equal("irq_o after W1C", vif.irq, 0);

    // Sixteen more errors: the seventeenth finds the log full
    for (int i = 2; i <= 17; i++) ring_doorbell(2, i);
    wait_cycles(8);
    expect_register("ERRLOG_COUNT after an overflow", RegErrlogCount, 32'h8000_0010);
    expect_register("IRQ_STATUS after an overflow", RegIrqStatus, 32'h3);

    // Cause 1 alone raises irq_o and clears alone
    reg_write(RegIrqEnable, 32'h2);
    wait_cycles(2);
    expect_equal("irq_o with only ERRLOG_OVERFLOW enabled", vif.irq, 1);
    reg_write(RegIrqStatus, 32'h2);
    wait_cycles(2);
    expect_register("IRQ_STATUS after W1C of ERRLOG_OVERFLOW", RegIrqStatus, 32'h1);
    expect_equal("irq_o after W1C of ERRLOG_OVERFLOW", vif.irq, 0);
    reg_write(RegIrqEnable, 32'h3);

    // The first pop takes one entry and clears OVERFLOW
    expect_log(2, CodeBadDoorbell, 1, 0);
    expect_register("ERRLOG_COUNT after the first pop", RegErrlogCount, 15);
    for (int i = 2; i <= 16; i++) expect_log(2, CodeBadDoorbell, i, 0);
    expect_register("ERRLOG_COUNT after 16 pops", RegErrlogCount, 0);
    expect_register("ERRLOG_INFO of an empty log", RegErrlogInfo, 0);
    expect_register("ERRLOG_INDEX of an empty log", RegErrlogIndex, 0);
    expect_register("ERRLOG_ADDR_LO of an empty log", RegErrlogAddrLo, 0);
    expect_register("ERRLOG_ADDR_HI of an empty log", RegErrlogAddrHi, 0);
    reg_write(RegErrlogPop, 0);
    expect_register("ERRLOG_COUNT after a pop of an empty log", RegErrlogCount, 0);
    reg_write(RegIrqStatus, 32'hF);
    wait_cycles(2);
    expect_equal("irq_o after all causes cleared", vif.irq, 0);
    expect_register("PERF_DOORBELLS after the overflow", RegPerfDoorbells, 22);

    // A clear through PERF_CYCLES_LO also clears the others
    reg_write(RegPerfCyclesLo, 0);
    expect_register("PERF_DOORBELLS after a clear", RegPerfDoorbells, 0);
    expect_register("PERF_RETIRED after a clear", RegPerfRetired, 0);
    expect_register("PERF_RD_BEATS after a clear", RegPerfRdBeats, 0);
    expect_register("PERF_WR_BEATS after a clear", RegPerfWrBeats, 0);

    // So do writes to each of the other five, made after one doorbell
    foreach (perf_registers[i]) begin
      ring_doorbell(2, 40);
      wait_cycles(8);
      expect_register("PERF_DOORBELLS before a clear", RegPerfDoorbells, 1);
      reg_write(perf_registers[i], 32'hFFFF_FFFF);
      clear_first = write_handshake_cycle;
      clear_last  = vif.cycle;
      expect_register($sformatf("PERF_DOORBELLS after a write to 0x%03h", perf_registers[i]),
                      RegPerfDoorbells, 0);
      check_cycles(clear_first, clear_last);
      reg_write(RegErrlogPop, 0);
    end
    reg_write(RegIrqStatus, 32'hF);
    expect_register("ECC_CORRECTED at the end", RegEccCorrected, 0);
    drain();
  endtask

  // =============================================================================
  // Error log addresses
  // =============================================================================

  // One error a queue, each with the address its log entry must carry
  task test_errlog_addresses();
    table_t      table_value;
    key_t        keys[4];
    int          num_keys;
    job_t        job        [8];
    longint      signal     [2];
    longint      barrier    [2];
    longint      completion;
    logic [31:0] value;
    bit  [511:0] packet;
    int          index;
    int          pasid = 1;
    setup_queues(9, 4, 1);

    // Queue 0 bad key count, queue 1 scratch too short_region, 2 read error, 3 write error
    for (int q = 0; q < 4; q++) begin
      load_table(q == 1 ? "sort_multirun_fence" : "sort_random_small", pasid, table_value, keys,
                 num_keys);
      prepare_sort(pasid, table_value, keys, num_keys, table_value.rows * 16, job[q]);
      if (q == 2) tb_error_range(pasid, table_value.column[0].base + 64 * 100, 64);
    end
    tb_host_write(pasid, job[0].descriptor + 4, 0, 1);
    submit(0, job_packet(PktSort, 0, job[0]), 1, index);
    tb_host_write(pasid, job[1].descriptor + 16, 64, 8);
    submit(1, job_packet(PktSort, 0, job[1]), 1, index);
    submit(2, job_packet(PktSort, 0, job[2]), 1, index);
    tb_error_range(pasid, job[3].output_base, 64);
    submit(3, job_packet(PktSort, 0, job[3]), 1, index);

    // Queue 4 negative signal, queue 5 signal read error
    for (int i = 0; i < 2; i++) begin
      new_completion(pasid, signal[i]);
      new_completion(pasid, barrier[i]);
    end
    tb_host_write(pasid, signal[0], -5, 8);
    tb_error_range(pasid, signal[1], 64);
    submit(4, barrier_packet(PktBarrierOr, 0, 0, signal[0], 0, 0, 0, barrier[0]), 1, index);
    submit(5, barrier_packet(PktBarrierAnd, 0, signal[1], 0, 0, 0, 0, barrier[1]), 1, index);

    // Queue 6 aborted after its first packet is released
    sort_case("sort_multirun_fence", 6, -1, 0, job[6], index);
    value = 0;
    for (int i = 0; i < 4000 && value == 0; i++) begin
      reg_read(queue_reg(6, QwRdIndex), value);
    end
    tb_abort(6);
    reg_write(queue_reg(6, QwCtrl), 2);

    // Queue 7 malformed packet, queue 8 fetch error on its slot
    new_completion(pasid, completion);
    packet = command_packet(PktSort, 0, job[0].descriptor, job[0].output_base, 64, 0, completion);
    packet[7:0] = 8'd12;
    submit(7, packet, 1, index);
    tb_error_range(pasid, slot_va(8, 0), 64);
    submit(8, packet, 1, index);

    expect_signal(0, job[0], -CodeInvalidDescriptor);
    expect_signal(1, job[1], -CodeScratchOverflow);
    expect_signal(2, job[2], -CodeMemoryError);
    expect_signal(3, job[3], -CodeMemoryError);
    expect_value(pasid, barrier[0], -CodeBarrierFailed);
    expect_value(pasid, barrier[1], -CodeMemoryError);
    expect_signal(6, job[6], -CodeAborted);
    drain();
    collect_log();
    expect_log_entry(0, CodeInvalidDescriptor, 0, job[0].descriptor);
    expect_log_entry(1, CodeScratchOverflow, 0, job[1].scratch);
    expect_log_entry(2, CodeMemoryError, 0, -1);
    expect_log_entry(3, CodeMemoryError, 0, -1);
    expect_log_entry(4, CodeBarrierFailed, 0, signal[0]);
    expect_log_entry(5, CodeMemoryError, 0, signal[1]);
    expect_log_entry(6, CodeAborted, 1, 0);
    expect_log_entry(7, CodeMalformedPacket, 0, slot_va(7, 0));
    expect_log_entry(8, CodeMemoryError, 0, slot_va(8, 0));
    if (log_entries.size() != 0) fail($sformatf("%0d unexpected error log entries", log_entries.size()));
  endtask

  // A write error in the middle of the output, with many bursts still open,
  // must hold the record until every other burst of the job has its B
  task test_sort_write_error_fence();
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    job_t   job;
    int     index;
    setup_queues(1, 4);
    load_table("sort_random_small", 1, table_value, keys, num_keys);
    prepare_sort(1, table_value, keys, num_keys, table_value.rows * 16, job);
    tb_error_range(1, job.output_base + 64 * 600, 64);
    submit(0, job_packet(PktSort, 0, job), 1, index);
    expect_signal(0, job, -CodeMemoryError);
    drain();
    collect_log();
    expect_log_entry(0, CodeMemoryError, 0, -1);
  endtask

  // =============================================================================
  // Random mix
  // =============================================================================

  typedef struct {
    job_t job;
    int   queue;
    bit   may_suspend;
    bit   resumed;
  } mix_job_t;

  mix_job_t mix_jobs[$];
  string    mix_note;
  int       mix_short_percent;
  int       mix_abort_percent;
  bit       mix_recover;
  bit       mix_long;
  int       mix_aborts;
  longint   mix_signals[$];
  table_t   mix_table[4];
  key_t     mix_keys[4][4];
  int       mix_num_keys[4];

  // Only queue 0 is aborted, and it takes no barrier and no injected error,
  // because the spec leaves free which of two such outcomes a job gets
  localparam int MixQueues = 6;
  localparam int AbortQueue = 0;
  localparam int ResumeQueue = MixQueues - 1;

  function bit queue_usable(input int q);
    if (tb_model_queue(q, 0) != 1) return 0;
    return next_index[q] - int'(tb_host_read(ring_pasid[q], rdidx_va[q], 4)) < (1 << ring_log2[q]);
  endfunction

  task mix_submit(input int q, input pkt_type_e kind, input bit barrier, input job_t job,
                  input bit may_suspend);
    mix_job_t entry;
    int       index;
    entry.job = job;
    entry.queue = q;
    entry.may_suspend = may_suspend;
    entry.resumed = 0;
    submit(q, job_packet(kind, barrier, job), 1, index);
    $display("mix [%0d]: queue %0d packet %0d type %0d barrier %0d region %0d bytes, %s", vif.cycle,
             q, index, kind, barrier, job.output_size, mix_note);
    mix_jobs.push_back(entry);
    if (!may_suspend) mix_signals.push_back(job.completion);
  endtask

  // Job over one of the preloaded tables, with a region that may be too short_region
  task mix_command(input int q, input int kind, input bit barrier);
    job_t   job;
    table_t none = '{default: 0, column: '{default: '{default: 0}}};
    int     pasid = ring_pasid[q];
    int     pick;
    int     short_region = mix_short_percent < 0 ? $urandom_range(0, 3) == 0 :
        $urandom_range(0, 99) < mix_short_percent;
    longint out_bytes;
    if (kind == 0) begin
      int record_bytes;
      pick = $urandom_range(0, 2);
      // Regions stay at 16 bytes a row for short keys, so the earlier seeds keep their jobs
      record_bytes = key_bytes(mix_table[pick], mix_keys[pick], mix_num_keys[pick]) + 8;
      if (record_bytes < 16) record_bytes = 16;
      out_bytes = mix_table[pick].rows * record_bytes;
      if (short_region) out_bytes = $urandom_range(1, int'(mix_table[pick].rows) - 1) * record_bytes;
      prepare_sort(pasid, mix_table[pick], mix_keys[pick], mix_num_keys[pick], out_bytes, job);
      mix_note = $sformatf("sort of table %0d", pick);
      mix_submit(q, PktSort, barrier, job, short_region);
    end else if (kind == 1) begin
      int choices[4] = '{0, 1, 3, 10};
      int bits = choices[$urandom_range(0, 3)];
      int mode;
      out_bytes = short_region ? 20_000 : 6000 * 16 + 16384 + 1024 * 64;
      job.descriptor   = tb_alloc(pasid, 512);
      job.output_size  = out_bytes;
      job.output_base  = tb_alloc(pasid, out_bytes + 64);
      job.scratch      = 0;
      job.continuation = tb_alloc(pasid, 512);
      new_completion(pasid, job.completion);
      tb_host_fill(pasid, job.output_base, out_bytes, 8'hA5);
      mode = $urandom_range(0, 1);
      write_descriptor(pasid, job.descriptor, PktPartition, mix_num_keys[3], mix_keys[3],
                       mix_table[3], none, 0, 0, 0, bits, mode);
      mix_note = $sformatf("partition bits %0d mode %0d", bits, mode);
      mix_submit(q, PktPartition, barrier, job, short_region);
    end else begin
      string build[3] = '{"join_build", "join_dup_build", "join_prefix63_build"};
      string probe[3] = '{"join_probe", "join_dup_probe", "join_prefix63_probe"};
      int    side = $urandom_range(0, mix_long ? 2 : 1);
      int    join_type;
      out_bytes = short_region ? 16 * $urandom_range(50, 800) : 1 << 20;
      join_type = $urandom_range(0, 4);
      prepare_join(q, build[side], probe[side], join_type, out_bytes, job);
      mix_note = $sformatf("join of %s, type %0d", build[side], join_type);
      mix_submit(q, PktJoin, barrier, job, short_region);
    end
  endtask

  // Resumes suspended jobs through the resume queue, which takes no barriers
  task mix_resume(input int limit);
    job_t     job;
    mix_job_t added[$];
    int       index;
    int       count = mix_jobs.size();
    for (int i = 0; i < count && added.size() < limit; i++) begin
      if (!queue_usable(ResumeQueue)) break;
      if (mix_jobs[i].resumed || tb_host_read(1, mix_jobs[i].job.completion, 8) != 2) continue;
      mix_jobs[i].resumed = 1;
      resume_job(ResumeQueue, mix_jobs[i].queue, mix_jobs[i].job, 1 << 20, job, index);
      $display("mix [%0d]: queue %0d packet %0d resumes the job of queue %0d at 0x%0h", vif.cycle,
               ResumeQueue, index, mix_jobs[i].queue, mix_jobs[i].job.completion);
      added.push_back('{job, ResumeQueue, 0, 0});
    end
    foreach (added[i]) mix_jobs.push_back(added[i]);
  endtask

  // Barriers only name earlier jobs, so no two queues can wait on each other
  task mix_barrier(input int q);
    longint  signal[5];
    longint  completion;
    job_t    job;
    int      index;
    for (int i = 0; i < 5; i++) begin
      signal[i] = 0;
      if (mix_signals.size() != 0 && $urandom_range(0, 2) != 0)
        signal[i] = mix_signals[$urandom_range(0, mix_signals.size() - 1)];
    end
    new_completion(1, completion);
    submit(q, barrier_packet($urandom_range(0, 1) ? PktBarrierAnd : PktBarrierOr,
                             $urandom_range(0, 3) == 0, signal[0], signal[1], signal[2], signal[3],
                             signal[4], completion), 1, index);
    $display("mix [%0d]: queue %0d packet %0d barrier on 0x%0h 0x%0h 0x%0h 0x%0h 0x%0h", vif.cycle, q,
             index, signal[0], signal[1], signal[2], signal[3], signal[4]);
    job = '{default: 0};
    job.completion = completion;
    mix_jobs.push_back('{job, q, 0, 1});
  endtask

  task test_random_mix();
    string names[4] = '{"sort_random_small", "sort_zipf_small", "sort_suspend", "partition_input"};
    int mix_ops;
    int packets;
    int q;
    if (!$value$plusargs("mix_ops=%d", mix_ops)) mix_ops = 7;
    if (!$value$plusargs("mix_packets=%d", packets)) packets = 40;
    if (!$value$plusargs("mix_short=%d", mix_short_percent)) mix_short_percent = -1;
    if (!$value$plusargs("mix_abort=%d", mix_abort_percent)) mix_abort_percent = 3;
    mix_recover = $test$plusargs("mix_recover");
    mix_long = $test$plusargs("mix_long");
    mix_aborts = 0;
    if (mix_long) names[1] = "sort_long_mix";
    void'($urandom(seed));
    setup_queues(MixQueues, 4, 1);
    foreach (names[i]) load_table(names[i], 1, mix_table[i], mix_keys[i], mix_num_keys[i]);

    for (int n = 0; n < packets; n++) begin
      int choice = $urandom_range(0, 99);
      if (n % 10 == 0) begin
        tb_set_latency($urandom_range(20, 400), $urandom_range(20, 400), $urandom_range(0, 10));
        $display("mix [%0d]: latency %0d/%0d stall %0d%%", vif.cycle, tb_latency(0), tb_latency(1),
                 tb_latency(2));
      end
      if (mix_recover) mix_recover_queue();
      q = $urandom_range(0, ResumeQueue - 1);
      if (!queue_usable(q)) begin
        wait_cycles(500);
        continue;
      end
      if (choice < 60) begin
        int kind = $urandom_range(0, 2);
        if (!mix_ops[kind]) kind = 0;
        mix_command(q, kind, $urandom_range(0, 9) == 0);
      end else if (choice < 72 && q != AbortQueue) begin
        mix_barrier(q);
      end else if (choice < 82) begin
        mix_resume(2);
      end else if (choice < 87 && q != AbortQueue) begin
        job_t job;
        int   error_beat;
        prepare_sort(1, mix_table[0], mix_keys[0], mix_num_keys[0], mix_table[0].rows * 16, job);
        error_beat = $urandom_range(0, 1000);
        tb_error_range(1, job.output_base + 64 * error_beat, 64);
        mix_note = $sformatf("sort of table 0, write error at beat %0d", error_beat);
        mix_submit(q, PktSort, 0, job, 1);
      end else if (choice < 87 + mix_abort_percent && tb_model_queue(AbortQueue, 0) == 1) begin
        tb_abort(AbortQueue);
        reg_write(queue_reg(AbortQueue, QwCtrl), 2);
        mix_aborts++;
        $display("mix [%0d]: queue %0d aborted", vif.cycle, AbortQueue);
      end else begin
        wait_cycles($urandom_range(200, 4000));
      end
    end

    // Resume whatever is still suspended until nothing is left. A packet left
    // in the ring of a stopped queue never writes its record, so the host
    // cancels its signal with -1 to release the barriers that name it.
    for (int round = 0; round < 40; round++) begin
      int waiting = 0;
      settle_error_queues();
      foreach (mix_jobs[i]) begin
        logic [31:0] status;
        if (tb_host_read(1, mix_jobs[i].job.completion, 8) != 1) continue;
        waiting++;
        if (tb_model_queue(mix_jobs[i].queue, 0) != 2) continue;
        reg_read(queue_reg(mix_jobs[i].queue, QwStatus), status);
        if (status[1:0] != 2 || status[15:8] != 0) continue;
        tb_host_write(1, mix_jobs[i].job.completion, -1, 8);
        tb_model_step();
      end
      mix_resume(8);
      if (waiting == 0 && tb_model_pending() == 0) break;
      wait_cycles(10_000);
    end
    $display("random mix: %0d packets, %0d completions checked, %0d aborts", mix_jobs.size(),
             tb_completions(), mix_aborts);
    drain();
    check_mix_totals();
  endtask

  // The aborted queue is disabled, its packets left in the ring are skipped
  // and cancelled by the host, and it is enabled again
  task mix_recover_queue();
    logic [31:0] status;
    logic [31:0] rd_index;
    int          pasid = ring_pasid[AbortQueue];
    if (tb_model_queue(AbortQueue, 0) != QueueError) return;
    reg_read(queue_reg(AbortQueue, QwStatus), status);
    if (status[1:0] != QueueError || status[15:8] != 0) return;
    reg_read(queue_reg(AbortQueue, QwRdIndex), rd_index);
    void'(tb_unlaunched(AbortQueue, rd_index));
    if (tb_model_queue(AbortQueue, 0) != QueueError || tb_model_queue(AbortQueue, 5) != 0)
      return;
    foreach (mix_jobs[i]) begin
      if (mix_jobs[i].queue != AbortQueue || tb_host_read(pasid, mix_jobs[i].job.completion, 8) != 1)
        continue;
      tb_host_write(pasid, mix_jobs[i].job.completion, -1, 8);
    end
    reg_write(queue_reg(AbortQueue, QwCtrl), 0);
    tb_queue_enable(AbortQueue, 0);
    for (int index = int'(rd_index); index != next_index[AbortQueue]; index++)
      tb_host_write(pasid, slot_va(AbortQueue, index), 0, 2);
    reg_write(queue_reg(AbortQueue, QwRdIndex), next_index[AbortQueue]);
    tb_host_write(pasid, rdidx_va[AbortQueue], next_index[AbortQueue], 4);
    tb_queue_config(AbortQueue, ring_va[AbortQueue], ring_log2[AbortQueue], pasid,
                    rdidx_va[AbortQueue], next_index[AbortQueue]);
    reg_write(queue_reg(AbortQueue, QwCtrl), 1);
    tb_queue_enable(AbortQueue, 1);
    tb_model_step();
    $display("mix [%0d]: queue %0d enabled again at packet %0d, %0d packets skipped", vif.cycle,
             AbortQueue, next_index[AbortQueue], next_index[AbortQueue] - int'(rd_index));
  endtask

  // Every record the design wrote was checked, and the counters agree with
  // the testbench's own counts
  task check_mix_totals();
    int written = 0;
    foreach (mix_jobs[i]) begin
      longint signal = tb_host_read(1, mix_jobs[i].job.completion, 8);
      if (signal != 1 && signal != -1) written++;
    end
    expect_equal("completion records checked by the scoreboard", tb_completions(), written);
    expect_register("PERF_DOORBELLS of the mix", RegPerfDoorbells, doorbells_rung);
    expect_register("PERF_LAUNCHED of the mix", RegPerfLaunched, tb_completions());
    expect_register("PERF_RETIRED of the mix", RegPerfRetired, tb_completions());
    expect_register("PERF_RD_BEATS of the mix", RegPerfRdBeats, tb_beats(0));
    expect_register("PERF_WR_BEATS of the mix", RegPerfWrBeats, tb_beats(1));
    expect_register("ECC_CORRECTED of the mix", RegEccCorrected, 0);
    expect_register("ECC_UNCORRECTABLE of the mix", RegEccUncorrectable, 0);
  endtask

  // =============================================================================
  // Random mix reductions
  // =============================================================================

  // The 9-byte nullable key of join_build and join_probe, where keys that agree
  // in bytes 0 to 7 but differ in byte 8 must not match. A semi JOIN fills its
  // region of 1,376 bytes (172 records), and the RESUME through queue 1 takes
  // the rest.
  task test_mix_semi_join_nullable_suspend();
    job_t first;
    job_t resumed;
    int   index;
    setup_queues(2, 4, 1);
    prepare_join(0, "join_build", "join_probe", JoinSemi, 172 * 8, first);
    submit(0, job_packet(PktJoin, 0, first), 1, index);
    expect_signal(0, first, 2);
    resume_job(1, 0, first, 1 << 20, resumed, index);
    expect_signal(1, resumed, 0);
    drain();
  endtask

  // Anti JOIN of the same tables into a region that takes every record
  task test_mix_anti_join_nullable_key();
    job_t job;
    int   index;
    setup_queues(1, 4, 1);
    prepare_join(0, "join_build", "join_probe", JoinAnti, 1 << 20, job);
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    expect_signal(0, job, 0);
    drain();
  endtask

  // Two SORTs of one queue, each with a write error in its own output region,
  // run side by side. The error that puts the queue into the error state must
  // end its own job with MEMORY_ERROR and be logged for that packet. The other
  // job ends with MEMORY_ERROR or, when the queue stopped first, QUEUE_ERROR.
  task test_mix_two_write_errors();
    table_t table_value;
    key_t   keys      [4];
    int     num_keys;
    job_t   job       [2];
    int     error_beat[2] = '{934, 771};
    longint signal    [2];
    int     cause;
    int     index;
    setup_queues(1, 4, 1);
    tb_set_latency(56, 231, 0);
    load_table("sort_random_small", 1, table_value, keys, num_keys);
    for (int i = 0; i < 2; i++) begin
      prepare_sort(1, table_value, keys, num_keys, table_value.rows * 16, job[i]);
      tb_error_range(1, job[i].output_base + 64 * error_beat[i], 64);
    end
    for (int i = 0; i < 2; i++) submit(0, job_packet(PktSort, 0, job[i]), 1, index);
    for (int i = 0; i < 2; i++) wait_signal(1, job[i].completion, signal[i]);
    drain();
    collect_log();
    if (log_entries.size() != 1) begin
      fail($sformatf("%0d error log entries, expected 1", log_entries.size()));
    end else begin
      cause = log_entries[0].index;
      $display("error log: packet %0d, address 0x%0h, signals %0d and %0d", cause,
               log_entries[0].addr, signal[0], signal[1]);
      expect_log_entry(0, CodeMemoryError, cause, -1);
      if (cause < 0 || cause > 1) begin
        fail($sformatf("error logged for packet %0d", cause));
      end else begin
        expect_equal("signal of the packet that stopped the queue", signal[cause], -CodeMemoryError);
        if (signal[1-cause] != -CodeMemoryError && signal[1-cause] != -CodeQueueError)
          fail($sformatf("signal %0d of the other packet", signal[1-cause]));
      end
    end
  endtask

  // =============================================================================
  // Scan rates
  // =============================================================================

  // Each rate runs from the first read of the input to the last output write
  task perf_scan_rates();
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    job_t   job;
    int     index;
    longint cycles;
    setup_queues(1, 4);

    load_table("perf_gather", 1, table_value, keys, num_keys);
    prepare_sort(1, table_value, keys, num_keys, table_value.rows * 16, job);
    tb_watch(0, 1, table_value.rowid_list, table_value.rows * 8);
    tb_watch(2, 1, job.output_base, job.output_size);
    submit(0, job_packet(PktSort, 0, job), 1, index);
    expect_signal(0, job, 0);
    cycles = tb_watch_cycle(2, 1, 1) - tb_watch_cycle(0, 0, 0);
    $display("PERF gather SORT: %0d rows in %0d cycles, %0.3f rows a cycle", table_value.rows,
             cycles, real'(table_value.rows) / real'(cycles));

    load_table("perf_narrow_scan", 1, table_value, keys, num_keys);
    prepare_sort(1, table_value, keys, num_keys, table_value.rows * 16, job);
    tb_watch(0, 1, table_value.column[0].base, table_value.rows * 2);
    tb_watch(2, 1, job.output_base, job.output_size);
    submit(0, job_packet(PktSort, 0, job), 1, index);
    expect_signal(0, job, 0);
    cycles = tb_watch_cycle(2, 1, 1) - tb_watch_cycle(0, 0, 0);
    $display("PERF narrow scan: %0d rows of 8 columns (12 bytes) in %0d cycles, %0.3f rows a cycle",
             table_value.rows, cycles, real'(table_value.rows) / real'(cycles));
    drain();
  endtask
