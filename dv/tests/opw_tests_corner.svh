  // =============================================================================
  // opw_tests_corner.svh : Corner cases of the engines and of abort
  // =============================================================================

  // =============================================================================
  // Shared steps
  // =============================================================================

  // Key flags byte of key definition 0: [0] descending, [1] nulls last
  task set_key_order(input int pasid, input job_t job, input int order);
    tb_host_write(pasid, job.descriptor + 35, order, 1);
  endtask

  // Waits until a watched range sees its first read or write beat
  task wait_watch(input int slot, input int write, input string what);
    longint guard = 0;
    while (tb_watch_cycle(slot, write, 0) < 0 && guard < timeout_cycles) begin
      wait_cycles(16);
      guard += 16;
    end
    if (tb_watch_cycle(slot, write, 0) < 0) fail({"never saw ", what});
  endtask

  // =============================================================================
  // SORT
  // =============================================================================

  // 36,000 equal keys make two runs, so every region fills during the merge
  // pass. The second region is not a multiple of the record, and the last one
  // takes exactly the 9,000 records left. Row IDs are also checked here, so a
  // lost, repeated or reordered record is caught without the model.
  task test_sort_merge_resume_equal();
    job_t   job;
    job_t   next_job;
    job_t   regions  [4];
    longint sizes    [3] = '{9000 * 16 + 8, 9000 * 16, 9000 * 16};
    longint signals  [3] = '{2, 2, 0};
    longint expected_row = 0;
    longint key;
    int     index;
    int     pasid;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    sort_case("sort_equal_multirun", 0, 9000, 0, job, index);
    expect_signal(0, job, 2);
    regions[0] = job;
    foreach (sizes[i]) begin
      resume_job(0, 0, job, sizes[i], next_job, index);
      expect_signal(0, next_job, signals[i]);
      regions[i+1] = next_job;
      job = next_job;
    end

    key = tb_host_read(pasid, regions[0].output_base, 8);
    foreach (regions[r]) begin
      longint rows = tb_host_read(pasid, regions[r].completion + 16, 8);
      expect_equal($sformatf("records in region %0d", r), rows, 9000);
      for (longint i = 0; i < rows; i++) begin
        longint record = regions[r].output_base + 16 * i;
        if (tb_host_read(pasid, record, 8) != key ||
            tb_host_read(pasid, record + 8, 8) != expected_row) begin
          fail($sformatf("region %0d record %0d holds row %0d, expected row %0d", r, i,
                         tb_host_read(pasid, record + 8, 8), expected_row));
          break;
        end
        expected_row++;
      end
    end
    expect_equal("records over all regions", expected_row, 36000);
    drain();
  endtask

  // =============================================================================
  // Abort with a barrier waiting
  // =============================================================================

  // Queue 0 is aborted once run generation writes its scratch region and queue
  // 1 once the merge pass reads it. Barriers of queues 2 and 3 wait on their
  // signals, and a SORT behind the barrier of queue 2 must never launch.
  task test_sort_abort_barrier_bursts();
    job_t   sorts   [2];
    job_t   behind;
    longint barriers[2];
    longint done_signal;
    longint open_signal;
    int     index;
    int     pasid = 1;
    setup_queues(4, 4, 1);
    new_completion(pasid, barriers[0]);
    new_completion(pasid, barriers[1]);
    new_completion(pasid, done_signal);
    new_completion(pasid, open_signal);
    tb_host_write(pasid, done_signal, 0, 8);

    // Abort during run generation
    sort_case("sort_multirun_fence", 0, -1, 0, sorts[0], index);
    tb_watch(4, pasid, sorts[0].scratch, 32769 * 16);
    submit(2, barrier_packet(PktBarrierAnd, 0, sorts[0].completion, done_signal, 0, 0, 0,
                             barriers[0]), 1, index);
    sort_case("sort_single_row", 2, -1, 0, behind, index);
    wait_watch(4, 1, "a scratch write of run generation");
    if (tb_outstanding() == 0) fail("no burst in flight at the first abort");
    tb_abort(0);
    reg_write(queue_reg(0, QwCtrl), 2);
    expect_signal(0, sorts[0], -CodeAborted);
    expect_value(pasid, barriers[0], -CodeBarrierFailed);

    // Abort during the merge pass
    sort_case("sort_multirun_fence", 1, -1, 0, sorts[1], index);
    tb_watch(5, pasid, sorts[1].scratch, 32769 * 16);
    submit(3, barrier_packet(PktBarrierOr, 0, open_signal, 0, 0, sorts[1].completion, 0,
                             barriers[1]), 1, index);
    wait_watch(5, 0, "a scratch read of the merge pass");
    wait_cycles(200);
    if (tb_outstanding() == 0) fail("no burst in flight at the second abort");
    tb_abort(1);
    reg_write(queue_reg(1, QwCtrl), 2);
    expect_signal(1, sorts[1], -CodeAborted);
    expect_value(pasid, barriers[1], -CodeBarrierFailed);

    drain();
    expect_equal("record of the SORT behind a failed barrier", tb_host_read(pasid,
                 behind.completion, 8), 1);
  endtask

  // =============================================================================
  // Float specials and nulls as JOIN and PARTITION keys
  // =============================================================================

  // binary32 keys with NaN, -0.0, +0.0, infinities and nulls on both sides,
  // under each of the four orderings
  task test_join_float_special_orders();
    job_t jobs [$];
    job_t job;
    int   types[4] = '{JoinInner, JoinLeft, JoinRight, JoinAnti};
    int   index;
    setup_queues(1, 5);
    for (int order = 0; order < 4; order++) begin
      foreach (types[t]) begin
        prepare_join(0, "join_special_build", "join_special_probe", types[t], 1 << 20, job);
        set_key_order(ring_pasid[0], job, order);
        submit(0, job_packet(PktJoin, 0, job), 1, index);
        jobs.push_back(job);
      end
    end
    foreach (jobs[i]) expect_done(0, jobs[i], 0);
    drain();
  endtask

  // binary64 keys with the same specials, radix mode at p = 10, where the null
  // byte and the top two value bits choose the partition, and hash mode at p = 7
  task test_partition_float_special_orders();
    job_t jobs[$];
    job_t job;
    int   index;
    setup_queues(1, 4);
    for (int order = 0; order < 4; order++) begin
      prepare_partition_case(0, "partition_special", 10, 0, 1 << 16, job);
      set_key_order(ring_pasid[0], job, order);
      submit(0, job_packet(PktPartition, 0, job), 1, index);
      jobs.push_back(job);
      prepare_partition_case(0, "partition_special", 7, 1, 1 << 16, job);
      set_key_order(ring_pasid[0], job, order);
      submit(0, job_packet(PktPartition, 0, job), 1, index);
      jobs.push_back(job);
    end
    foreach (jobs[i]) expect_done(0, jobs[i], 0);
    drain();
  endtask

  // =============================================================================
  // Empty and single-row inputs
  // =============================================================================

  // At p = 10 the header alone is 16,384 bytes and one 16-byte record needs
  // 16,448. A region one byte short suspends, and its RESUME gets the exact size.
  task test_partition_p10_empty_single();
    job_t   jobs    [$];
    job_t   short_jobs[2];
    job_t   resumed;
    job_t   job;
    longint filter_program;
    int     index;
    int     pasid;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    for (int mode = 0; mode < 2; mode++) begin
      prepare_partition_case(0, "sort_empty", 10, mode, 16384, job);
      submit(0, job_packet(PktPartition, 0, job), 1, index);
      jobs.push_back(job);
      prepare_partition_case(0, "sort_single_row", 10, mode, 16448, job);
      submit(0, job_packet(PktPartition, 0, job), 1, index);
      jobs.push_back(job);
    end

    // Key below zero rejects the single row
    filter_program = new_program(pasid);
    write_predicate(pasid, filter_program, 0, 0, KindUnsigned, OpLt, 0, 0, 64);
    prepare_partition_case(0, "sort_single_row", 10, 1, 16384, job);
    attach_filter(pasid, job, filter_program, 1, 0);
    submit(0, job_packet(PktPartition, 0, job), 1, index);
    jobs.push_back(job);

    prepare_partition_case(0, "sort_empty", 10, 0, 16383, short_jobs[0]);
    submit(0, job_packet(PktPartition, 0, short_jobs[0]), 1, index);
    prepare_partition_case(0, "sort_single_row", 10, 1, 16447, short_jobs[1]);
    submit(0, job_packet(PktPartition, 0, short_jobs[1]), 1, index);
    foreach (jobs[i]) expect_done(0, jobs[i], 0);
    expect_done(0, short_jobs[0], 2);
    expect_done(0, short_jobs[1], 2);
    expect_equal("required bytes of an empty input",
                 tb_host_read(pasid, short_jobs[0].completion + 32, 8), 16384);
    expect_equal("required bytes of one row",
                 tb_host_read(pasid, short_jobs[1].completion + 32, 8), 16448);
    resume_job(0, 0, short_jobs[0], 16384, resumed, index);
    expect_done(0, resumed, 0);
    resume_job(0, 0, short_jobs[1], 16448, resumed, index);
    expect_done(0, resumed, 0);
    drain();
  endtask

  // Single rows with one equal key on both sides, each join type under three
  // filters that reject every build row, every probe row or both. Queue 1 runs
  // an empty side against a single row whose filter rejects it.
  task test_join_filter_rejects_all();
    job_t   jobs   [$];
    int     queue_of[$];
    job_t   job;
    longint programs[3];
    int     counts  [3] = '{1, 1, 2};
    int     index;
    int     pasid;
    setup_queues(2, 4, 1);
    pasid = 1;
    foreach (programs[i]) programs[i] = new_program(pasid);
    write_predicate(pasid, programs[0], 0, 0, KindUnsigned, OpLt, 0, 0, 64);
    write_predicate(pasid, programs[1], 0, 0, KindUnsigned, OpLt, 2, 0, 64);
    write_predicate(pasid, programs[2], 0, 0, KindUnsigned, OpLt, 0, 0, 64);
    write_predicate(pasid, programs[2], 1, 0, KindUnsigned, OpLt, 2, 0, 64);

    for (int t = 0; t < 5; t++) begin
      foreach (programs[f]) begin
        prepare_join(0, "join_single", "join_single", t, 4096, job);
        attach_filter(pasid, job, programs[f], counts[f], 0);
        submit(0, job_packet(PktJoin, 0, job), 1, index);
        jobs.push_back(job);
        queue_of.push_back(0);
      end
      prepare_join(1, "sort_empty", "join_single", t, 4096, job);
      attach_filter(pasid, job, programs[1], 1, 0);
      submit(1, job_packet(PktJoin, 0, job), 1, index);
      jobs.push_back(job);
      queue_of.push_back(1);
      prepare_join(1, "join_single", "sort_empty", t, 4096, job);
      attach_filter(pasid, job, programs[0], 1, 0);
      submit(1, job_packet(PktJoin, 0, job), 1, index);
      jobs.push_back(job);
      queue_of.push_back(1);
    end
    foreach (jobs[i]) expect_done(queue_of[i], jobs[i], 0);
    drain();
  endtask

  // =============================================================================
  // Filtered partitioned JOIN
  // =============================================================================

  // 14,000 build rows of 64-byte keys are above the on-chip limit of 13,107
  // before the filter and below it after. The filters test column 1 of each
  // side, which is no key column, so the partition scans must pass every
  // record that the table scans let through.
  task test_join_filter_partitioned();
    job_t   job  [2];
    int     types[2] = '{JoinInner, JoinRight};
    int     index;
    int     pasid;
    longint filter_program;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    filter_program = new_program(pasid);
    write_predicate(pasid, filter_program, 0, 1, KindUnsigned, OpLt, 0, 0, 64);
    write_predicate(pasid, filter_program, 1, 1, KindUnsigned, OpIn, 2, 3, 72);
    write_bytes(pasid, filter_program + 64, '{8'h00, 8'h00, 8'h00, 8'h06});
    write_bytes(pasid, filter_program + 72, '{8'h00, 8'h00, 8'h00, 8'h01});
    write_bytes(pasid, filter_program + 80, '{8'h00, 8'h00, 8'h00, 8'h04});
    write_bytes(pasid, filter_program + 88, '{8'h00, 8'h00, 8'h00, 8'h07});
    foreach (types[i]) begin
      prepare_join(0, "join_filter_build_large", "join_filter_probe_large", types[i], 1 << 20,
                   job[i]);
      attach_filter(pasid, job[i], filter_program, 2, 8'h00);
      submit(0, job_packet(PktJoin, 0, job[i]), 1, index);
    end
    foreach (job[i]) expect_done(0, job[i], 0);
    drain();
  endtask
