  // =============================================================================
  // opw_tests_review.svh : Long-key ties, dispatch, abort reuse, filter rate
  // =============================================================================

  // =============================================================================
  // Shared steps
  // =============================================================================

  // Bulk read bursts between AR and last beat
  function int bulk_reads_in_flight();
    int total = 0;
    for (int id = 4; id < 64; id++) total += tb_reads_in_flight(id);
    return total;
  endfunction

  // Waits until the block has released the header of packet index, which it
  // does only after the packet launched
  task wait_launched(input int q, input int index, input string what);
    longint guard = 0;
    while (int'(tb_host_read(ring_pasid[q], rdidx_va[q], 4)) - index <= 0 && guard < timeout_cycles) begin
      step();
      guard++;
    end
    if (int'(tb_host_read(ring_pasid[q], rdidx_va[q], 4)) - index <= 0) fail({what, " never launched"});
  endtask

  // Adjacent records of one region with equal keys, and with equal first
  // prefix_bytes key bytes but different keys
  task count_ties(input int pasid, input job_t job, input int record_bytes, input int prefix_bytes,
                  output longint equal_keys, output longint prefix_only);
    longint rows = tb_host_read(pasid, job.completion + 16, 8);
    int     key_length = record_bytes - 8;
    bit     [7:0] previous[];
    bit     [7:0] current[];
    previous    = new[key_length];
    current     = new[key_length];
    equal_keys  = 0;
    prefix_only = 0;
    for (longint i = 0; i < rows; i++) begin
      longint record = job.output_base + i * record_bytes;
      bit     same_prefix = 1;
      bit     same_key = 1;
      for (int b = 0; b < key_length; b++) begin
        current[b] = 8'(tb_host_read(pasid, record + b, 1));
        if (i > 0 && current[b] != previous[b]) begin
          same_key = 0;
          if (b < prefix_bytes) same_prefix = 0;
        end
      end
      if (i > 0 && same_key) equal_keys++;
      if (i > 0 && same_prefix && !same_key) prefix_only++;
      previous = current;
    end
  endtask

  // =============================================================================
  // Long keys with mixed prefix ties
  // =============================================================================

  // Three runs of 64-byte nullable string keys. Each group of 16 input rows
  // holds keys that tie on their first 8 bytes, keys with distinct prefixes,
  // or both, and equal keys recur within groups and across runs. Order 0 is
  // ascending with nulls first, order 1 descending with nulls last.
  task test_sort_long_mixed_prefix();
    table_t table_value;
    key_t   keys        [4];
    key_t   sort_keys   [4];
    int     num_keys;
    job_t   jobs        [2];
    job_t   single      [$];
    int     record_bytes;
    longint equal_keys;
    longint prefix_only;
    int     index;
    int     pasid;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    load_table("sort_long_mixed_groups", pasid, table_value, keys, num_keys);
    record_bytes = key_bytes(table_value, keys, num_keys) + 8;

    for (int order = 0; order < 2; order++) begin
      sort_keys = keys;
      sort_keys[0].descending = order == 1;
      sort_keys[0].nulls_last = order == 1;
      prepare_sort(pasid, table_value, sort_keys, num_keys, table_value.rows * record_bytes,
                   jobs[order]);
      submit(0, job_packet(PktSort, 0, jobs[order]), 1, index);
    end

    for (int order = 0; order < 2; order++) begin
      expect_signal(0, jobs[order], 0);
      single.delete();
      single.push_back(jobs[order]);
      check_sorted_regions(pasid, single, table_value.rows, record_bytes,
                           $sformatf("mixed prefixes, order %0d", order));

      // The null byte comes first, so the prefix spans key bytes 0 to 8
      count_ties(pasid, jobs[order], record_bytes, 9, equal_keys, prefix_only);
      $display("order %0d: %0d neighbours with equal keys, %0d with only the 8-byte prefix tied",
               order, equal_keys, prefix_only);
      if (equal_keys < 100) fail("too few equal keys to show stability");
      if (prefix_only < 100) fail("too few keys with tied 8-byte prefixes");
    end
    drain();
  endtask

  // =============================================================================
  // Dispatch under a gather
  // =============================================================================

  // Queue 0 gathers 4,096 random rows and holds many bulk read IDs. Queues 4
  // to 7 each wait in a barrier on five signals, polled every 16 cycles, so
  // signal reads are in flight. Queue 3 is idle, and each of its doorbells is
  // rung only while both kinds of reads are outstanding. Its SORT packets wait
  // for the engines of the gather and are checked at the end.
  localparam int DispatchSamples = 8;
  localparam int GatherReadsWanted = 16;

  task test_dispatch_under_gather();
    table_t table_value;
    key_t   keys        [4];
    int     num_keys;
    job_t   gather;
    job_t   idle_jobs   [$];
    job_t   job;
    longint barriers    [4];
    longint hold        [4];
    longint delay;
    longint worst = -1;
    int     bulk;
    int     signal_reads;
    int     most = 0;
    int     samples = 0;
    int     index;
    int     pasid = 1;
    void'($urandom(seed));
    setup_queues(8, 4, 1);
    reg_write(RegSignalPoll, 16);

    load_table("dispatch_gather", pasid, table_value, keys, num_keys);
    prepare_sort(pasid, table_value, keys, num_keys, table_value.rows * 16, gather);
    submit(0, job_packet(PktSort, 0, gather), 1, index);

    // Barriers of AND and OR kind on the gather and four host signals
    foreach (hold[i]) new_completion(pasid, hold[i]);
    for (int q = 4; q < 8; q++) begin
      new_completion(pasid, barriers[q-4]);
      submit(q, barrier_packet(q % 2 ? PktBarrierOr : PktBarrierAnd, 0, hold[0], gather.completion,
                               hold[1], hold[2], hold[3], barriers[q-4]), 1, index);
    end

    load_table("sort_single_row", pasid, table_value, keys, num_keys);
    while (samples < DispatchSamples && tb_host_read(pasid, gather.completion, 8) == 1) begin
      wait_cycles($urandom_range(300, 1200));
      for (int i = 0; i < 4000; i++) begin
        bulk = bulk_reads_in_flight();
        signal_reads = tb_reads_in_flight(1);
        if (bulk > most) most = bulk;
        if (bulk >= GatherReadsWanted && signal_reads > 0) break;
        step();
      end
      if (bulk < GatherReadsWanted || signal_reads == 0) continue;

      prepare_sort(pasid, table_value, keys, num_keys, 16, job);
      vif.watch_addr  = slot_va(3, next_index[3]);
      vif.fetch_cycle = -1;
      submit(3, job_packet(PktSort, 0, job), 1, index);
      for (int i = 0; i < 200 && vif.fetch_cycle < 0; i++) step();
      idle_jobs.push_back(job);
      if (vif.fetch_cycle < 0) begin
        fail($sformatf("doorbell %0d: no fetch within 200 cycles", samples));
        break;
      end
      delay = vif.fetch_cycle - doorbell_cycle;
      $display("DISPATCH under a gather: %0d cycles from doorbell handshake to fetch ARVALID (target 16), %0d bulk and %0d signal reads in flight",
               delay, bulk, signal_reads);
      if (delay > 16) fail($sformatf("doorbell %0d: dispatch over 16 cycles", samples));
      if (delay > worst) worst = delay;
      samples++;
    end
    $display("DISPATCH under a gather: worst %0d cycles over %0d doorbells, at most %0d bulk reads seen in flight",
             worst, samples, most);
    if (samples < DispatchSamples / 2) begin
      fail($sformatf("only %0d doorbells found %0d bulk reads and a signal read in flight", samples,
                     GatherReadsWanted));
    end

    foreach (hold[i]) tb_host_write(pasid, hold[i], 0, 8);
    tb_model_step();
    expect_signal(0, gather, 0);
    foreach (idle_jobs[i]) expect_signal(3, idle_jobs[i], 0);
    foreach (barriers[i]) expect_value(pasid, barriers[i], 0);
    drain();
  endtask

  // =============================================================================
  // Engines reused after an abort
  // =============================================================================

  // Job A runs on queue victim. Once it reaches the abort point, job B is
  // submitted on queue next, launches and waits for the engines that A
  // holds. Queue victim is then aborted, so B takes those engines in the
  // cycles after the kill. Abort points: 0 the first scratch write and 1 the
  // first scratch read of a SORT, 2 the first build read and 3 the first
  // probe read of a JOIN.
  task abort_and_reuse(input int victim, input int next, input int point);
    job_t   first;
    job_t   second;
    longint watched;
    longint watched_bytes;
    int     slot = point;
    int     index;
    int     pasid = ring_pasid[victim];
    string  names[4] = '{"run generation", "the merge pass", "the build", "the probe"};

    if (point < 2) begin
      sort_case("sort_multirun_fence", victim, -1, 0, first, index);
      watched = first.scratch;
      watched_bytes = 32769 * 16;
    end else begin
      prepare_join(victim, "abort_join_build", "join_probe", JoinInner, 1 << 22, first);
      watched = tb_host_read(pasid, first.descriptor + (point == 2 ? 128 : 320), 8);
      watched_bytes = tb_host_read(pasid, first.descriptor + (point == 2 ? 64 : 256), 8) * 8;
      tb_watch(slot, pasid, watched, watched_bytes);
      submit(victim, job_packet(PktJoin, 0, first), 1, index);
    end
    if (point < 2) tb_watch(slot, pasid, watched, watched_bytes);
    wait_watch(slot, point == 0, {"a beat of ", names[point]});

    if (point < 2) begin
      sort_case("sort_multirun_fence", next, -1, 0, second, index);
    end else begin
      prepare_join(next, "abort_join_build", "join_probe", point == 2 ? JoinRight : JoinAnti,
                   1 << 22, second);
      submit(next, job_packet(PktJoin, 0, second), 1, index);
    end
    wait_launched(next, index, "job B");
    if (tb_host_read(pasid, first.completion, 8) != 1) fail({"job A ended during ", names[point]});
    if (tb_host_read(pasid, second.completion, 8) != 1) fail("job B ended before the abort");
    $display("abort during %s at cycle %0d with %0d bursts on the port", names[point], vif.cycle,
             tb_outstanding());
    tb_abort(victim);
    reg_write(queue_reg(victim, QwCtrl), 2);

    expect_signal(victim, first, -CodeAborted);
    expect_signal(next, second, 0);
  endtask

  task test_abort_engine_reuse();
    setup_queues(8, 4, 1);
    for (int point = 0; point < 4; point++) abort_and_reuse(2 * point, 2 * point + 1, point);
    drain();
  endtask

  // =============================================================================
  // Filter rate on a long string
  // =============================================================================

  // SORTs of 64-byte string keys whose first 32 bytes are all 'a', with a
  // LT predicate on the key, so only the last 32 bytes decide the compare.
  // The first keeps about one row in eight and the second keeps none, which
  // leaves the run generator idle. The scan of the key column is timed from
  // its first to its last read beat, and the filter sees every row of it.
  task test_filter_long_string_rate();
    table_t table_value;
    key_t   keys        [4];
    int     num_keys;
    job_t   job;
    longint filter_program;
    longint scan_cycles;
    real    rate;
    int     index;
    int     pasid;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    load_table("filter_long_string", pasid, table_value, keys, num_keys);

    for (int keep_none = 0; keep_none < 2; keep_none++) begin
      prepare_sort(pasid, table_value, keys, num_keys, table_value.rows * 72, job);
      filter_program = new_program(pasid);
      write_predicate(pasid, filter_program, 0, 0, KindString, OpLt, 0, 0, 64);
      tb_host_fill(pasid, filter_program + 64, 64, 8'h61);
      if (!keep_none) tb_host_write(pasid, filter_program + 64 + 32, 8'h62, 1);
      attach_filter(pasid, job, filter_program, 1, 0);

      tb_watch(0, pasid, table_value.column[0].base, table_value.rows * 64);
      submit(0, job_packet(PktSort, 0, job), 1, index);
      expect_signal(0, job, 0);
      scan_cycles = tb_watch_cycle(0, 0, 1) - tb_watch_cycle(0, 0, 0) + 1;
      rate = real'(table_value.rows) / real'(scan_cycles);
      $display("PERF filter on a 64-byte string: %0d rows in %0d cycles, %0.3f rows a cycle, %0d kept",
               table_value.rows, scan_cycles, rate, tb_host_read(pasid, job.completion + 16, 8));
      if (tb_watch_beats(0, 0) < table_value.rows) fail("the key column was not read whole");
      if (rate < 0.9) begin
        fail($sformatf("filter on a 64-byte string: %0.3f rows a cycle, below 0.9", rate));
      end
    end
    drain();
  endtask

  // =============================================================================
  // Every queue in flight
  // =============================================================================

  // Queues 0 to 47 each launch a barrier and queues 48 to 63 a single-row
  // SORT, so all 64 queues and 16 jobs are in flight at once. The barriers
  // take AND and OR kinds with one to five signals, and half of them fail on
  // a signal that turns negative. Each SORT carries its own acquire and
  // release scopes. A failing OR barrier waits on signals that never change
  // besides the negative one, because a poll that read a released signal
  // before the negative one would complete it.
  task test_all_queues_in_flight();
    table_t         table_value;
    key_t           keys        [4];
    int             num_keys;
    job_t           jobs        [$];
    job_t           job;
    longint         records     [48];
    longint         signal      [5];
    longint         hold;
    longint         negative;
    longint         done;
    longint         late;
    bit     [511:0] packet;
    int             index;
    int             pasid = 1;
    setup_queues(64, 2, 1);
    new_completion(pasid, hold);
    new_completion(pasid, negative);
    new_completion(pasid, done);
    new_completion(pasid, late);
    tb_host_write(pasid, done, 0, 8);

    for (int q = 0; q < 48; q++) begin
      bit is_or = q >= 24;
      bit fails = q % 24 >= 12;
      int count = 1 + q % 24 % 5;
      signal = '{default: 0};
      for (int s = 0; s < count; s++) signal[s] = is_or ? late : done;
      signal[0] = fails ? negative : hold;
      new_completion(pasid, records[q]);
      packet = barrier_packet(is_or ? PktBarrierOr : PktBarrierAnd, 0, signal[0], signal[1],
                              signal[2], signal[3], signal[4], records[q]);
      packet[12:9] = 4'(q);
      submit(q, packet, 1, index);
    end

    load_table("sort_single_row", pasid, table_value, keys, num_keys);
    for (int q = 48; q < 64; q++) begin
      prepare_sort(pasid, table_value, keys, num_keys, 16, job);
      packet = job_packet(PktSort, q % 2, job);
      packet[12:9] = 4'(q);
      submit(q, packet, 1, index);
      jobs.push_back(job);
    end
    foreach (jobs[i]) expect_signal(48 + i, jobs[i], 0);

    tb_host_write(pasid, negative, -1, 8);
    tb_model_step();
    tb_host_write(pasid, hold, 0, 8);
    tb_model_step();
    foreach (records[q]) expect_value(pasid, records[q], q % 24 >= 12 ? -CodeBarrierFailed : 0);
    drain();
  endtask
