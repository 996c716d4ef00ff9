  // =============================================================================
  // opw_tests_chain_corner.svh : Equal-key chains, suspend and abort of JOIN
  // =============================================================================

  // =============================================================================
  // Shared steps
  // =============================================================================

  // Chain bursts seen since the start of the test, at most 21 in flight
  task expect_chain_reads(input string what);
    $display("%s: %0d chain reads, at most %0d in flight, addresses 0x%0h to 0x%0h", what,
             tb_ar_count(3), tb_reads_peak(3), tb_ar_span(3, 1), tb_ar_span(3, 2));
    if (tb_ar_count(3) == 0) fail({what, ": no chain read (read ID 3) was issued"});
    if (tb_reads_peak(3) > 21)
      fail($sformatf("%s: %0d chain bursts in flight, above 21", what, tb_reads_peak(3)));
  endtask

  // Follows a job through its suspensions, one RESUME a region, and checks
  // the record count of every region against the records still owed
  task join_regions(input int q, input job_t job, input longint region_bytes,
                    input longint record_bytes, input longint total_records,
                    input int min_suspends);
    job_t   current = job;
    job_t   next_job;
    int     index;
    int     suspends = 0;
    longint value;
    longint rows;
    longint emitted = 0;
    longint fits = region_bytes / record_bytes;
    forever begin
      wait_signal(ring_pasid[q], current.completion, value);
      rows = tb_host_read(ring_pasid[q], current.completion + 16, 8);
      $display("region %0d at cycle %0d: signal %0d, %0d records", suspends, vif.cycle, value,
               rows);
      emitted += rows;
      if (value == 2) begin
        expect_equal($sformatf("records in suspended region %0d", suspends), rows, fits);
        suspends++;
        if (suspends > total_records / fits + 1) begin
          fail("the join suspends more often than its records allow");
          break;
        end
        resume_job(q, q, current, region_bytes, next_job, index);
        current = next_job;
      end else begin
        expect_equal($sformatf("signal of the last region %0d", suspends), value, 0);
        break;
      end
    end
    expect_equal("records over all regions", emitted, total_records);
    if (suspends < min_suspends)
      fail($sformatf("%0d suspensions, the case needs at least %0d", suspends, min_suspends));
  endtask

  // Waits for the abort point: 0 the first build read, 1 the first scratch
  // write, 2 a chain walk with bursts in flight. Scratch slot 1 of the watch
  // sees only chain lines, because an on-chip build writes nothing else there.
  task wait_abort_point(input int point, input job_t job, output bit reached);
    longint guard = 0;
    reached = 0;
    while (!reached && guard < timeout_cycles &&
           tb_host_read(ring_pasid[0], job.completion, 8) == 1) begin
      step();
      guard++;
      case (point)
        0:       reached = tb_watch_cycle(0, 0, 0) >= 0;
        1:       reached = tb_watch_cycle(1, 1, 0) >= 0;
        default: reached = tb_watch_beats(1, 0) >= 16 && tb_reads_in_flight(3) > 0;
      endcase
    end
  endtask

  // =============================================================================
  // All build keys equal
  // =============================================================================

  // 4,096 copies of one key, far more than a bucket pair holds. Four probe
  // rows match and the rest do not. The 8-byte chain leaves the on-chip
  // overflow area, while 64-byte keys keep their chain on chip (they did so
  // up to 12,288 copies), so only the first must read chain lines in memory.
  task test_join_equal_chain(input string build_name, input string probe_name,
                             input bit memory_chain);
    job_t jobs[$];
    tb_strict_reads(1);
    setup_queues(1, 4);
    join_all_types(0, build_name, probe_name, 1 << 20, jobs);
    foreach (jobs[i]) expect_done(0, jobs[i], 0);
    if (memory_chain) expect_chain_reads(build_name);
    else $display("%s: %0d chain reads", build_name, tb_ar_count(3));
    drain();
  endtask

  // 13,140 copies of one 60-byte key among 13,160 build rows are above the
  // on-chip limit of 13,107 and stay in one partition at both levels. The
  // probe holds that key twice, other build keys and keys that no build row
  // has. The right outer join also reads the chain lines in memory for its
  // unmatched build rows.
  task test_join_partition_one_key();
    job_t job;
    int   index;
    tb_strict_reads(1);
    setup_queues(1, 4);
    prepare_join(0, "one_key_part_build", "one_key_part_probe", JoinRight, 1 << 20, job);
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    expect_done(0, job, 0);
    expect_chain_reads("one_key_part_build");
    drain();
  endtask

  // =============================================================================
  // Suspend and resume over chains in memory
  // =============================================================================

  // Every region takes a little over a quarter of the records, and its size
  // is no multiple of the record, so the job suspends four times
  task test_join_chain_suspend(input string build_name, input string probe_name,
                               input int join_type, input longint total_records);
    job_t   job;
    int     index;
    longint record_bytes = join_type >= JoinSemi ? 8 : 16;
    longint region_bytes = (total_records / 4 - 100) * record_bytes + 8;
    tb_strict_reads(1);
    setup_queues(1, 4);
    prepare_join(0, build_name, probe_name, join_type, region_bytes, job);
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    join_regions(0, job, region_bytes, record_bytes, total_records, 3);
    expect_chain_reads(build_name);
    drain();
  endtask

  // =============================================================================
  // Abort with chain reads, a barrier waiting and a third queue running
  // =============================================================================

  // Queue 0 runs the equal-key join and is aborted at the given point. Queue
  // 1 waits on its signal with a barrier and holds a SORT behind it, which
  // must never launch. Queue 2 runs one JOIN from the start and one SORT
  // submitted at the abort, and both must complete OK.
  task test_join_abort_point(input int point);
    job_t   job;
    job_t   behind;
    job_t   running;
    job_t   late;
    longint barrier;
    longint done_signal;
    longint build_base;
    int     index;
    int     pasid = 1;
    bit     reached;
    string  names[3] = '{"the build", "the chain writes", "the chain walk"};
    tb_strict_reads(1);
    setup_queues(3, 4, 1);
    new_completion(pasid, barrier);
    new_completion(pasid, done_signal);
    tb_host_write(pasid, done_signal, 0, 8);

    prepare_join(0, "equal_chain_build", "equal_chain_probe", JoinInner, 1 << 20, job);
    build_base = tb_host_read(pasid, job.descriptor + 128, 8);
    tb_watch(0, pasid, build_base, 4096 * 8);
    tb_watch(1, pasid, job.scratch, tb_host_read(pasid, job.descriptor + 16, 8));
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    submit(1, barrier_packet(PktBarrierAnd, 0, done_signal, job.completion, 0, 0, 0, barrier), 1,
           index);
    sort_case("sort_single_row", 1, -1, 0, behind, index);
    prepare_join(2, "join_build", "join_probe", JoinLeft, 1 << 20, running);
    submit(2, job_packet(PktJoin, 0, running), 1, index);

    wait_abort_point(point, job, reached);
    if (!reached) begin
      fail({"the join ended before ", names[point]});
      return;
    end
    $display("abort during %s at cycle %0d: %0d bursts on the port, %0d chain reads in flight",
             names[point], vif.cycle, tb_outstanding(), tb_reads_in_flight(3));
    if (tb_outstanding() == 0) fail("no burst in flight at the abort");
    sort_case("sort_random_small", 2, -1, 0, late, index);
    tb_abort(0);
    reg_write(queue_reg(0, QwCtrl), 2);

    expect_done(0, job, -CodeAborted);
    expect_value(pasid, barrier, -CodeBarrierFailed);
    expect_done(2, running, 0);
    expect_done(2, late, 0);
    drain();
    expect_equal("record of the SORT behind the failed barrier",
                 tb_host_read(pasid, behind.completion, 8), 1);
  endtask
