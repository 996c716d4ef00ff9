  // =============================================================================
  // opw_tests_queue_rules.svh : Queue control, HELD, late errors and key shapes
  // =============================================================================

  // =============================================================================
  // Shared steps
  // =============================================================================

  // Table of rows random 8-byte unsigned keys in column 0, sorted on column 0
  task random_key_table(input int pasid, input longint rows, output table_t table_value,
                        output key_t keys[4], output int num_keys);
    table_value = '{default: 0, column: '{default: '{default: 0}}};
    keys = '{default: '{default: 0}};
    table_value.rows = rows;
    table_value.num_columns = 1;
    table_value.column[0].kind = KindUnsigned;
    table_value.column[0].width = 8;
    table_value.column[0].stride = 8;
    table_value.column[0].base = tb_alloc(pasid, rows * 8 + 64);
    for (longint r = 0; r < rows; r++)
      tb_host_write(pasid, table_value.column[0].base + 8 * r, {$urandom, $urandom}, 8);
    keys[0].kind = KindUnsigned;
    keys[0].width = 8;
    num_keys = 1;
  endtask

  // Hash H of section 11.1 for a key of one 8-byte word
  function automatic longint unsigned partition_hash(input longint unsigned word);
    longint unsigned x = word;
    x = x ^ (x >> 31);
    x = x * 64'h9E37_79B9_7F4A_7C15;
    return x ^ (x >> 29);
  endfunction

  // Output region of a PARTITION of 8-byte unsigned keys, from section 11.2
  function automatic longint partition_required(input int pasid, input table_t table_value,
                                                 input int bits, input int mode);
    longint count[int];
    longint required = ((64'd16 << bits) + 63) / 64 * 64;
    for (longint r = 0; r < table_value.rows; r++) begin
      longint unsigned key = tb_host_read(pasid, table_value.column[0].base + 8 * r, 8);
      int part = 0;
      if (bits > 0 && mode == 0) part = int'(key[63:48] >> (16 - bits));
      if (bits > 0 && mode == 1) part = int'(partition_hash(key) >> (64 - bits));
      count[part] = count.exists(part) ? count[part] + 1 : 1;
    end
    foreach (count[j]) required += (count[j] * 16 + 63) / 64 * 64;
    return required;
  endfunction

  // PARTITION of a fresh random table whose region is exactly the required size
  task small_partition(input int q, input longint rows, input int bits, input int mode,
                       output job_t job, output table_t table_value);
    table_t none = '{default: 0, column: '{default: '{default: 0}}};
    key_t   keys[4];
    int     num_keys;
    int     pasid = ring_pasid[q];
    random_key_table(pasid, rows, table_value, keys, num_keys);
    job.descriptor   = tb_alloc(pasid, 512);
    job.output_size  = partition_required(pasid, table_value, bits, mode);
    job.output_base  = tb_alloc(pasid, job.output_size + 64);
    job.scratch      = 0;
    job.continuation = tb_alloc(pasid, 512);
    new_completion(pasid, job.completion);
    tb_host_fill(pasid, job.output_base, job.output_size, 8'hA5);
    write_descriptor(pasid, job.descriptor, PktPartition, num_keys, keys, table_value, none, 0, 0,
                     0, bits, mode);
  endtask

  // SORT of a fresh random table on queue q
  task small_sort(input int q, input longint rows, output job_t job, output table_t table_value);
    key_t keys[4];
    int   num_keys;
    random_key_table(ring_pasid[q], rows, table_value, keys, num_keys);
    prepare_sort(ring_pasid[q], table_value, keys, num_keys, rows * 16, job);
  endtask

  // Watch slot over column 0 of table 0 of a job's descriptor
  task watch_input(input int slot, input int pasid, input job_t job);
    tb_watch(slot, pasid, tb_host_read(pasid, job.descriptor + 128, 8),
             tb_host_read(pasid, job.descriptor + 64, 8) *
             tb_host_read(pasid, job.descriptor + 96, 2));
  endtask

  // HELD of queues 0 to held.size() - 1, against the expected counts and the
  // model. A job retires after its record, so every queue is idle first.
  task expect_held(input string when, input int held[]);
    logic [31:0] value;
    foreach (held[q]) wait_queue_idle(q, -1);
    foreach (held[q]) begin
      reg_read(queue_reg(q, QwHeld), value);
      expect_equal($sformatf("HELD of queue %0d %s", q, when), longint'(signed'(value)), held[q]);
      expect_equal($sformatf("model HELD of queue %0d %s", q, when), tb_model_queue(q, 4), held[q]);
    end
  endtask

  task expect_queue_code(input int q, input int code, input string when);
    logic [31:0] status;
    reg_read(queue_reg(q, QwStatus), status);
    expect_equal($sformatf("queue %0d state %s", q, when), status[1:0], QueueError);
    expect_equal($sformatf("queue %0d error code %s", q, when), status[31:16], code);
  endtask

  // Waits until the queue has nothing in flight and, unless rd_index is -1,
  // has written back rd_index
  task wait_queue_idle(input int q, input int rd_index);
    logic [31:0] status;
    longint      guard = 0;
    do begin
      wait_cycles(16);
      guard += 16;
      reg_read(queue_reg(q, QwStatus), status);
    end while ((status[15:8] != 0 ||
                (rd_index >= 0 && int'(tb_host_read(ring_pasid[q], rdidx_va[q], 4)) != rd_index)) &&
               guard < 20000);
    if (status[15:8] != 0) fail($sformatf("queue %0d never became idle", q));
  endtask

  // Software abort of queue q. RD_INDEX is read on both sides of it, because
  // the abort's log entry carries RD_INDEX at the abort.
  task abort_queue(input int q, output int rd_first, output int rd_last);
    logic [31:0] value;
    reg_read(queue_reg(q, QwRdIndex), value);
    rd_first = int'(value);
    tb_abort(q);
    reg_write(queue_reg(q, QwCtrl), 2);
    reg_read(queue_reg(q, QwRdIndex), value);
    rd_last = int'(value);
  endtask

  task expect_abort_log(input int q, input int rd_first, input int rd_last);
    int found = -1;
    foreach (log_entries[i]) if (found < 0 && log_entries[i].queue == q) found = i;
    if (found < 0) begin
      fail($sformatf("no error log entry for the abort of queue %0d", q));
      return;
    end
    expect_equal($sformatf("queue %0d log code", q), log_entries[found].code, CodeAborted);
    expect_equal($sformatf("queue %0d log address", q), log_entries[found].addr, 0);
    if (log_entries[found].index < rd_first || log_entries[found].index > rd_last)
      fail($sformatf("queue %0d log packet index %0d, RD_INDEX was %0d to %0d at the abort", q,
                     log_entries[found].index, rd_first, rd_last));
    log_entries.delete(found);
  endtask

  task expect_no_more_log(input string when);
    if (log_entries.size() != 0)
      fail($sformatf("%0d unexpected error log entries %s, the first of queue %0d code %0d",
                     log_entries.size(), when, log_entries[0].queue, log_entries[0].code));
    log_entries.delete();
  endtask

  // =============================================================================
  // Disable against an outstanding fetch
  // =============================================================================

  // A 2-slot queue gets one SORT of 1,000 rows, and the disable follows the doorbell's B
  // response by 0 to 60 cycles while the fetch is outstanding or just back.
  // An OKAY leaves the packet unlaunched in the ring, a SLVERR finds it
  // launched. Either way the queue is enabled at the same RD_INDEX and rung
  // again, and the packet runs exactly once.
  task test_queue_disable_meets_fetch();
    table_t      table_value;
    key_t        keys        [4];
    int          num_keys;
    job_t        job;
    logic [ 1:0] resp;
    logic [31:0] value;
    longint      descriptor_reads;
    int          index;
    int          pasid;
    int          left_in_ring = 0;
    int          refused = 0;
    void'($urandom(seed));
    setup_queues(1, 1);
    pasid = ring_pasid[0];
    tb_set_latency(5, 5, 0);
    random_key_table(pasid, 1000, table_value, keys, num_keys);

    for (int delay = 0; delay <= 60; delay += 3) begin
      prepare_sort(pasid, table_value, keys, num_keys, table_value.rows * 16, job);
      descriptor_reads = tb_ar_count(2);
      submit(0, job_packet(PktSort, 0, job), 1, index);
      wait_cycles(delay);
      axil_write(queue_reg(0, QwCtrl), 0, resp);

      if (resp == 2'b00) begin
        left_in_ring++;
        reg_read(queue_reg(0, QwStatus), value);
        expect_equal($sformatf("STATUS after a disable answered OKAY, delay %0d", delay), value, 0);
        wait_cycles(500);
        expect_equal($sformatf("record of the packet left in the ring, delay %0d", delay),
                     tb_host_read(pasid, job.completion, 8), 1);
        expect_equal($sformatf("descriptor reads after the disable, delay %0d", delay),
                     tb_ar_count(2), descriptor_reads);
        expect_equal($sformatf("header of the packet left in the ring, delay %0d", delay),
                     tb_host_read(pasid, slot_va(0, index), 2), header(PktSort, 0));
        reg_read(queue_reg(0, QwRdIndex), value);
        expect_equal($sformatf("RD_INDEX after the disable, delay %0d", delay), value, index);
        if (failures != 0) break;
        void'(tb_disabled(0, index));
        reg_write(queue_reg(0, QwRdIndex), index);
        reg_write(queue_reg(0, QwCtrl), 1);
        tb_queue_enable(0, 1);
        ring_doorbell(0, index + 1);
      end else if (resp == 2'b10) begin
        refused++;
        reg_read(queue_reg(0, QwStatus), value);
        expect_equal($sformatf("state after a refused disable, delay %0d", delay), value[1:0], 1);
        expect_signal(0, job, 0);
        wait_queue_idle(0, index + 1);
        reg_write(queue_reg(0, QwCtrl), 0);
        tb_queue_enable(0, 0);
        reg_write(queue_reg(0, QwCtrl), 1);
        tb_queue_enable(0, 1);
        ring_doorbell(0, index + 1);
      end else begin
        fail($sformatf("disable answered %0d, delay %0d", resp, delay));
        break;
      end
      expect_signal(0, job, 0);
      if (failures != 0) break;
    end
    $display("disables: %0d left the packet in the ring, %0d refused", left_in_ring, refused);
    drain();
  endtask

  // =============================================================================
  // Read-only queue words
  // =============================================================================

  // STATUS, WR_INDEX, FETCH_INDEX and HELD ignore writes with OKAY, on a
  // disabled queue that holds a suspended SORT, a queue never enabled and an
  // active queue
  task test_queue_ro_word_writes();
    int unsigned words [4] = '{QwStatus, QwWrIndex, QwFetchIndex, QwHeld};
    int          queues[3] = '{0, 5, 1};
    job_t        job;
    logic [ 1:0] resp;
    logic [31:0] previous;
    logic [31:0] current;
    int          index;
    setup_queues(2, 4);
    sort_case("sort_suspend", 0, 1000, 0, job, index);
    expect_signal(0, job, 2);
    wait_queue_idle(0, index + 1);
    reg_write(queue_reg(0, QwCtrl), 0);
    tb_queue_enable(0, 0);
    reg_read(queue_reg(0, QwHeld), previous);
    expect_equal("HELD of the disabled queue", previous, 1);

    foreach (queues[i]) begin
      foreach (words[w]) begin
        reg_read(queue_reg(queues[i], words[w]), previous);
        axil_write(queue_reg(queues[i], words[w]), 32'h1234, resp);
        expect_equal($sformatf("response to a write of queue %0d word %0d", queues[i], words[w]),
                     resp, 2'b00);
        reg_read(queue_reg(queues[i], words[w]), current);
        expect_equal($sformatf("queue %0d word %0d after a write", queues[i], words[w]), current,
                     previous);
      end
    end
    drain();
  endtask

  // =============================================================================
  // PARTITION write errors and abort
  // =============================================================================

  // PARTITIONs of 20 to 100 rows over p and both modes, each with an error
  // response on one output line in the last two fifths of its region, then
  // SORTs on other queues with an error on one output line each. Every job
  // must end with MEMORY_ERROR and its own log entry.
  task test_partition_late_write_error();
    int     bits    [6] = '{0, 1, 2, 4, 7, 10};
    int     sorts = 12;
    job_t   job;
    job_t   sort_job[$];
    table_t table_value;
    longint lines;
    longint line;
    int     index;
    int     q = 0;
    void'($urandom(seed));
    setup_queues(12 + sorts, 4, 1);

    foreach (bits[b]) begin
      for (int mode = 0; mode < 2; mode++) begin
        small_partition(q, $urandom_range(20, 100), bits[b], mode, job, table_value);
        lines = job.output_size / 64;
        case (q % 4)
          0: line = lines - 1;
          1: line = lines * 3 / 5;
          2: line = lines * 4 / 5;
          default: line = lines - 2;
        endcase
        tb_error_range(1, job.output_base + 64 * line, 64);
        $display("partition on queue %0d: %0d rows, p %0d, mode %0d, error on line %0d of %0d", q,
                 table_value.rows, bits[b], mode, line, lines);
        submit(q, job_packet(PktPartition, 0, job), 1, index);
        expect_signal(q, job, -CodeMemoryError);
        wait_queue_idle(q, -1);
        collect_log();
        expect_log_entry(q, CodeMemoryError, 0, -1);
        expect_no_more_log($sformatf("after the partition of queue %0d", q));
        expect_queue_code(q, CodeMemoryError, "after its write error");
        q++;
      end
    end

    for (int i = 0; i < sorts; i++) begin
      small_sort(q + i, 160, job, table_value);
      tb_error_range(1, job.output_base + 64 * (30 + i % 10), 64);
      submit(q + i, job_packet(PktSort, 0, job), 1, index);
      sort_job.push_back(job);
    end
    foreach (sort_job[i]) expect_signal(q + i, sort_job[i], -CodeMemoryError);
    foreach (sort_job[i]) wait_queue_idle(q + i, -1);
    collect_log();
    foreach (sort_job[i]) expect_log_entry(q + i, CodeMemoryError, 0, -1);
    expect_no_more_log("after the sorts");
    drain();
  endtask

  // With 500 cycles of write-response latency, each PARTITION (and one SORT)
  // is aborted once its reads are done and no write was issued for 60 cycles.
  // Its B responses are still owed, so its record cannot have been issued
  // and must say ABORTED.
  task test_partition_abort_after_reads();
    int     bits [6] = '{0, 0, 3, 3, 10, 10};
    job_t   job;
    table_t table_value;
    longint guard;
    int     index;
    int     pasid = 1;
    void'($urandom(seed));
    setup_queues(7, 4, 1);
    tb_set_latency(300, 500, 5);

    for (int q = 0; q < 7; q++) begin
      if (q < 6) small_partition(q, $urandom_range(20, 60), bits[q], q % 2, job, table_value);
      else small_sort(q, 200, job, table_value);
      watch_input(0, pasid, job);
      tb_watch(1, pasid, job.output_base, job.output_size);
      submit(q, job_packet(q < 6 ? PktPartition : PktSort, 0, job), 1, index);

      guard = 0;
      while (guard < timeout_cycles &&
             (tb_watch_cycle(1, 1, 0) < 0 || bulk_reads_in_flight() != 0 ||
              tb_reads_in_flight(2) != 0 || vif.cycle - tb_watch_cycle(1, 1, 1) < 60)) begin
        step();
        guard++;
      end
      $display("queue %0d: %0d rows, last output write at %0d, abort at %0d", q, table_value.rows,
               tb_watch_cycle(1, 1, 1), vif.cycle);
      expect_equal($sformatf("record of queue %0d before the abort", q),
                   tb_host_read(pasid, job.completion, 8), 1);
      if (tb_outstanding() == 0) fail($sformatf("queue %0d owes no B response at the abort", q));
      tb_abort(q);
      reg_write(queue_reg(q, QwCtrl), 2);
      expect_signal(q, job, -CodeAborted);
      if (failures != 0) break;
    end
    drain();
  endtask

  // =============================================================================
  // HELD
  // =============================================================================

  // A RESUME aborted in its scan leaves HELD of the origin at 1, the retried
  // RESUME releases it, and a new suspension holds a barrier-bit packet back
  // until its own RESUME completes
  task test_held_resume_abort_retry();
    job_t first;
    job_t second;
    job_t aborted;
    job_t retried;
    job_t resumed;
    job_t behind;
    int   index;
    int   rd_first;
    int   rd_last;
    int   pasid = 1;
    setup_queues(3, 4, 1);
    sort_case("sort_suspend", 0, 1000, 0, first, index);
    expect_signal(0, first, 2);
    expect_held("after the suspension", '{1, 0, 0});
    if (failures != 0) return;

    watch_input(0, pasid, first);
    resume_job(1, 0, first, 3000 * 16, aborted, index);
    wait_watch(0, 0, "the scan of the RESUME");
    abort_queue(1, rd_first, rd_last);
    expect_signal(1, aborted, -CodeAborted);
    expect_held("after the aborted RESUME", '{1, 0, 0});
    if (failures != 0) return;

    resume_job(2, 0, first, 3000 * 16, retried, index);
    expect_signal(2, retried, 0);
    expect_held("after the retried RESUME", '{0, 0, 0});
    if (failures != 0) return;

    sort_case("sort_suspend", 0, 1000, 0, second, index);
    expect_signal(0, second, 2);
    expect_held("after the second suspension", '{1, 0, 0});
    if (failures != 0) return;
    sort_case("sort_single_row", 0, -1, 1, behind, index);
    wait_cycles(3000);
    expect_equal("record of the barrier-bit packet before the RESUME",
                 tb_host_read(pasid, behind.completion, 8), 1);
    expect_equal("read index of queue 0 before the RESUME",
                 tb_host_read(pasid, rdidx_va[0], 4), index);
    if (failures != 0) return;

    resume_job(2, 0, second, 3000 * 16, resumed, index);
    expect_signal(2, resumed, 0);
    expect_signal(0, behind, 0);
    expect_held("after the last RESUME", '{0, 0, 0});
    if (failures != 0) return;
    drain();
    collect_log();
    expect_abort_log(1, rd_first, rd_last);
    expect_no_more_log("at the end");
  endtask

  // An inner JOIN suspends, and its RESUME is refused for pass_kind 1, which
  // rule 1 of the JOIN continuation checks forbids. HELD of the origin stays
  // at 1 and a barrier-bit packet behind the JOIN waits for the good RESUME.
  task test_held_join_bad_pass_kind();
    job_t   suspended;
    job_t   refused;
    job_t   good;
    job_t   behind;
    longint pass_kind;
    int     index;
    int     pasid = 1;
    setup_queues(3, 4, 1);
    prepare_join(0, "join_resume_small_build", "join_resume_small_probe", JoinInner, 16 * 800,
                 suspended);
    submit(0, job_packet(PktJoin, 0, suspended), 1, index);
    expect_signal(0, suspended, 2);
    expect_held("after the suspension", '{1, 0, 0});
    if (failures != 0) return;
    pass_kind = tb_host_read(pasid, suspended.continuation + 8, 4);
    expect_equal("pass_kind of the suspended JOIN", pass_kind, 2);

    tb_host_write(pasid, suspended.continuation + 8, 1, 4);
    resume_job(1, 0, suspended, 1 << 20, refused, index);
    expect_signal(1, refused, -CodeInvalidDescriptor);
    expect_held("after the refused RESUME", '{1, 0, 0});
    if (failures != 0) return;
    sort_case("sort_single_row", 0, -1, 1, behind, index);
    wait_cycles(3000);
    expect_equal("record of the barrier-bit packet before the good RESUME",
                 tb_host_read(pasid, behind.completion, 8), 1);
    if (failures != 0) return;

    tb_host_write(pasid, suspended.continuation + 8, pass_kind, 4);
    resume_job(2, 0, suspended, 1 << 20, good, index);
    expect_signal(2, good, 0);
    expect_signal(0, behind, 0);
    expect_held("after the good RESUME", '{0, 0, 0});
    if (failures != 0) return;
    drain();
    collect_log();
    expect_log_entry(1, CodeInvalidDescriptor, 0, suspended.descriptor);
    expect_no_more_log("at the end");
  endtask

  // RESUMEs that end before their continuation is used: an error response on
  // beat 0 or beat 1 of the continuation read, and aborts at the first and
  // second control read and early in the scan. None of them changes a HELD
  // count, and the last RESUME releases the origin.
  task test_held_resume_early_failure();
    job_t   suspended;
    job_t   failed[5];
    job_t   good;
    longint control_reads;
    longint guard;
    int     rd_first[6];
    int     rd_last [6];
    int     index;
    int     pasid = 1;
    setup_queues(7, 4, 1);
    sort_case("sort_suspend", 0, 1000, 0, suspended, index);
    expect_signal(0, suspended, 2);
    expect_held("after the suspension", '{1, 0, 0, 0, 0, 0, 0});
    if (failures != 0) return;

    for (int beat = 0; beat < 2; beat++) begin
      tb_error_range(pasid, suspended.continuation + 64 * beat, 64);
      resume_job(1 + beat, 0, suspended, 3000 * 16, failed[beat], index);
      expect_signal(1 + beat, failed[beat], -CodeMemoryError);
      tb_error_clear();
    end
    expect_held("after the failed continuation reads", '{1, 0, 0, 0, 0, 0, 0});
    if (failures != 0) return;

    for (int read = 1; read <= 2; read++) begin
      control_reads = tb_ar_count(2);
      resume_job(2 + read, 0, suspended, 3000 * 16, failed[1 + read], index);
      guard = 0;
      while (tb_ar_count(2) - control_reads < read && guard < timeout_cycles) begin
        step();
        guard++;
      end
      abort_queue(2 + read, rd_first[2 + read], rd_last[2 + read]);
      expect_signal(2 + read, failed[1 + read], -CodeAborted);
    end
    expect_held("after the aborts at the control reads", '{1, 0, 0, 0, 0, 0, 0});
    if (failures != 0) return;

    watch_input(0, pasid, suspended);
    resume_job(5, 0, suspended, 3000 * 16, failed[4], index);
    wait_watch(0, 0, "the scan of the RESUME");
    abort_queue(5, rd_first[5], rd_last[5]);
    expect_signal(5, failed[4], -CodeAborted);
    expect_held("after the abort in the scan", '{1, 0, 0, 0, 0, 0, 0});
    if (failures != 0) return;

    resume_job(6, 0, suspended, 3000 * 16, good, index);
    expect_signal(6, good, 0);
    expect_held("after the good RESUME", '{0, 0, 0, 0, 0, 0, 0});
    if (failures != 0) return;
    drain();
    collect_log();
    expect_log_entry(1, CodeMemoryError, 0, -1);
    expect_log_entry(2, CodeMemoryError, 0, -1);
    for (int q = 3; q <= 5; q++) expect_abort_log(q, rd_first[q], rd_last[q]);
    expect_no_more_log("at the end");
  endtask

  // =============================================================================
  // Barrier ended by an abort
  // =============================================================================

  // SIGNAL_POLL is 8. A BARRIER_AND waits on a signal that holds 1, the host
  // writes -3 to it and 0 to 11 cycles later aborts the queue, at three read
  // latencies. The record must say ABORTED, with the abort's log entry and
  // code, or BARRIER_FAILED with its own log entry and code when the failure
  // took effect first.
  task test_barrier_abort_signal_in_flight();
    int          latencies[3] = '{20, 60, 300};
    longint      signal;
    longint      record;
    longint      value;
    logic [31:0] status;
    int          index;
    int          rd_first;
    int          rd_last;
    int          q = 0;
    int          pasid = 1;
    int          aborted = 0;
    int          failed_first = 0;
    setup_queues(36, 1, 1);
    reg_write(RegSignalPoll, 8);

    foreach (latencies[l]) begin
      tb_set_latency(latencies[l], latencies[l], 0);
      for (int delay = 0; delay < 12; delay++) begin
        new_completion(pasid, signal);
        new_completion(pasid, record);
        submit(q, barrier_packet(PktBarrierAnd, 0, signal, 0, 0, 0, 0, record), 1, index);
        wait_launched(q, index, "the barrier");
        wait_cycles(3 * latencies[l] + $urandom_range(0, 7));
        tb_host_write(pasid, signal, -3, 8);
        wait_cycles(delay);
        abort_queue(q, rd_first, rd_last);
        wait_signal(pasid, record, value);
        wait_queue_idle(q, -1);
        reg_read(queue_reg(q, QwStatus), status);
        collect_log();
        if (value == -CodeAborted) begin
          aborted++;
          expect_equal($sformatf("queue %0d code after an ABORTED barrier", q), status[31:16],
                       CodeAborted);
          expect_abort_log(q, rd_first, rd_last);
        end else if (value == -CodeBarrierFailed) begin
          failed_first++;
          expect_equal($sformatf("queue %0d code after a BARRIER_FAILED record", q),
                       status[31:16], CodeBarrierFailed);
          expect_log_entry(q, CodeBarrierFailed, 0, signal);
        end else begin
          fail($sformatf("barrier of queue %0d recorded %0d", q, value));
        end
        expect_no_more_log($sformatf("after the barrier of queue %0d", q));
        q++;
        if (failures != 0) break;
      end
      if (failures != 0) break;
    end
    $display("barriers: %0d ABORTED, %0d failed before the abort", aborted, failed_first);
    drain();
  endtask

  // =============================================================================
  // Two-column keys with a long string first
  // =============================================================================

  // Bytes of dictionary word w, so that both JOIN sides draw from one set
  function automatic byte word_byte(input int w, input int b);
    int unsigned mixed = (w + 1) * 32'h9E37_79B1 + b * 32'h85EB_CA77;
    return byte'(8'h61 + (mixed >> 24) % 8);
  endfunction

  // Column 0 a string of width bytes from 12 words, column 1 a 4-byte
  // unsigned value below 6, so string ties are broken by column 1
  task string_int_table(input int pasid, input int width, input longint rows,
                        output table_t table_value);
    table_value = '{default: 0, column: '{default: '{default: 0}}};
    table_value.rows = rows;
    table_value.num_columns = 2;
    table_value.column[0].kind = KindString;
    table_value.column[0].width = width;
    table_value.column[0].stride = width;
    table_value.column[0].base = tb_alloc(pasid, rows * width + 64);
    table_value.column[1].kind = KindUnsigned;
    table_value.column[1].width = 4;
    table_value.column[1].stride = 4;
    table_value.column[1].base = tb_alloc(pasid, rows * 4 + 64);
    for (longint r = 0; r < rows; r++) begin
      int w = $urandom_range(0, 11);
      for (int b = 0; b < width; b++)
        tb_host_write(pasid, table_value.column[0].base + r * width + b, word_byte(w, b), 1);
      tb_host_write(pasid, table_value.column[1].base + 4 * r, $urandom_range(0, 5), 4);
    end
  endtask

  // For every string width from 33 to 64 bytes, a SORT of 64 rows and an
  // inner JOIN of 64 rows a side on the keys (string, unsigned)
  task test_sort_join_string_int_keys();
    table_t build;
    table_t probe;
    key_t   keys[4];
    job_t   job;
    job_t   jobs[$];
    int     queue_of[$];
    int     kb;
    int     slot;
    int     index;
    int     pasid = 1;
    int     q;
    void'($urandom(seed));
    setup_queues(8, 4, 1);
    keys = '{default: '{default: 0}};
    keys[0].kind = KindString;
    keys[1].column = 1;
    keys[1].kind = KindUnsigned;
    keys[1].width = 4;
    keys[1].probe_column = 1;

    for (int width = 33; width <= 64; width++) begin
      q = width % 8;
      keys[0].width = width;
      kb = width + 4;
      string_int_table(pasid, width, 64, build);
      string_int_table(pasid, width, 64, probe);
      prepare_sort(pasid, build, keys, 2, 64 * (kb + 8), job);
      submit(q, job_packet(PktSort, 0, job), 1, index);
      jobs.push_back(job);
      queue_of.push_back(q);

      slot = (((kb + 7) / 8 * 8 + 8) + 15) / 16 * 16;
      job.descriptor   = tb_alloc(pasid, 512);
      job.output_size  = 1 << 20;
      job.output_base  = tb_alloc(pasid, job.output_size + 64);
      job.scratch      = tb_alloc(pasid, 64 * slot);
      job.continuation = tb_alloc(pasid, 512);
      new_completion(pasid, job.completion);
      write_descriptor(pasid, job.descriptor, PktJoin, 2, keys, build, probe, job.scratch,
                       64 * slot, JoinInner, 0, 0);
      submit(q, job_packet(PktJoin, 0, job), 1, index);
      jobs.push_back(job);
      queue_of.push_back(q);
    end
    foreach (jobs[i]) expect_signal(queue_of[i], jobs[i], 0);
    drain();
  endtask
