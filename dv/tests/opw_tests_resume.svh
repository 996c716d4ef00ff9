  // =============================================================================
  // opw_tests_resume.svh : Resume chains and continuation checks
  // =============================================================================

  // =============================================================================
  // Resume chains
  // =============================================================================

  // 3,000 records with 200 distinct keys, so runs of equal keys straddle every
  // region boundary. Region sizes in bytes include one that holds no record and
  // one that is not a multiple of the 16-byte record.
  task test_sort_resume_chain();
    job_t   job;
    job_t   next_job;
    int     index;
    longint regions[5] = '{333 * 16 + 10, 8, 16, 1000 * 16, 3000 * 16};
    longint signals[5] = '{2, 2, 2, 2, 0};
    setup_queues(1, 4);
    sort_case("sort_suspend", 0, 400, 0, job, index);
    expect_signal(0, job, 2);
    foreach (regions[i]) begin
      resume_job(0, 0, job, regions[i], next_job, index);
      expect_signal(0, next_job, signals[i]);
      job = next_job;
    end
    drain();
  endtask

  // Queue 1 is aborted with a sort in flight, and the suspended sort of queue 0
  // is resumed through queue 2 while the abort drains, then again through queue 0
  task test_sort_resume_after_abort();
    job_t suspended;
    job_t victim;
    job_t middle;
    job_t last;
    int   index;
    setup_queues(3, 4, 1);
    sort_case("sort_suspend", 0, 700, 0, suspended, index);
    expect_signal(0, suspended, 2);
    sort_case("sort_multirun_fence", 1, -1, 0, victim, index);
    wait_cycles(4000);
    expect_equal("sort still running at the abort", tb_host_read(1, victim.completion, 8), 1);
    tb_abort(1);
    reg_write(queue_reg(1, QwCtrl), 2);
    resume_job(2, 0, suspended, 900 * 16, middle, index);
    expect_signal(1, victim, -CodeAborted);
    expect_signal(2, middle, 2);
    resume_job(0, 0, middle, 3000 * 16, last, index);
    expect_signal(0, last, 0);
    drain();
  endtask

  // A RESUME whose continuation has a wrong magic, then one whose origin queue
  // is 64, each through its own queue. Both end with INVALID_DESCRIPTOR and
  // leave HELD of queue 0 at 1, and the repaired record then resumes.
  task test_resume_bad_continuation();
    job_t        suspended;
    job_t        bad       [2];
    job_t        good;
    logic [31:0] value;
    longint      magic;
    longint      origin;
    int          index;
    setup_queues(4, 4, 1);
    sort_case("sort_suspend", 0, 1000, 0, suspended, index);
    expect_signal(0, suspended, 2);
    magic  = tb_host_read(1, suspended.continuation, 4);
    origin = tb_host_read(1, suspended.continuation + 4, 4);
    expect_equal("continuation magic", magic, 32'h4F50_574E);
    expect_equal("continuation origin queue", origin, 0);

    tb_host_write(1, suspended.continuation, magic ^ 1, 4);
    resume_job(1, 0, suspended, 3000 * 16, bad[0], index);
    expect_signal(1, bad[0], -CodeInvalidDescriptor);
    tb_host_write(1, suspended.continuation, magic, 4);
    tb_host_write(1, suspended.continuation + 4, 64, 4);
    resume_job(2, 0, suspended, 3000 * 16, bad[1], index);
    expect_signal(2, bad[1], -CodeInvalidDescriptor);
    reg_read(queue_reg(0, QwHeld), value);
    expect_equal("HELD of queue 0 after two refused resumes", value, 1);

    tb_host_write(1, suspended.continuation + 4, origin, 4);
    resume_job(3, 0, suspended, 3000 * 16, good, index);
    expect_signal(3, good, 0);
    drain();
    collect_log();
    expect_log_entry(1, CodeInvalidDescriptor, 0, suspended.descriptor);
    expect_log_entry(2, CodeInvalidDescriptor, 0, suspended.descriptor);
    if (log_entries.size() != 0) fail($sformatf("%0d unexpected error log entries", log_entries.size()));
  endtask

  // =============================================================================
  // Leaf positions
  // =============================================================================

  // 70,000 records in three runs with 64 distinct keys, suspended four times in
  // its merge pass. Each resumed pass may read the remaining records of every
  // run and one partial line a run from the scratch region, nothing more.
  task test_sort_resume_leaf_traffic();
    job_t   job;
    job_t   next_job;
    longint regions  [4] = '{15000 * 16, 15000 * 16, 15000 * 16, 5000 * 16};
    longint signals  [4] = '{2, 2, 2, 0};
    longint rows = 70000;
    longint runs = 3;
    longint emitted = 20000;
    longint scratch_bytes;
    longint limit;
    longint beats;
    int     index;
    int     pasid;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    sort_case("sort_resume_runs", 0, emitted, 0, job, index);
    expect_signal(0, job, 2);
    scratch_bytes = tb_host_read(pasid, job.descriptor + 16, 8);

    foreach (regions[i]) begin
      tb_watch(3, pasid, job.scratch, scratch_bytes);
      resume_job(0, 0, job, regions[i], next_job, index);
      expect_signal(0, next_job, signals[i]);
      beats = tb_watch_beats(3, 0);
      limit = ((rows - emitted) * 16 + 63) / 64 + runs;
      $display("resume %0d: %0d scratch read beats for %0d remaining records, limit %0d", i,
               beats, rows - emitted, limit);
      if (beats > limit) begin
        fail($sformatf("resume %0d read %0d scratch beats, over the limit of %0d", i, beats,
                       limit));
      end
      emitted += regions[i] / 16;
      job = next_job;
    end
    drain();
  endtask

  // A two-run merge suspended at 20,000 records. Run 1 holds one record, so a
  // position of 2 lies past its end. Run 0 gives up the difference so that the
  // positions still add up to emitted and only the range rule is broken.
  task test_resume_leaf_past_end();
    job_t        suspended;
    job_t        bad;
    job_t        good;
    logic [31:0] value;
    longint      first;
    longint      second;
    int          index;
    int          pasid;
    setup_queues(3, 4, 1);
    pasid = ring_pasid[0];
    sort_case("sort_multirun_fence", 0, 20000, 0, suspended, index);
    expect_signal(0, suspended, 2);
    expect_equal("continuation leaf_count", tb_host_read(pasid, suspended.continuation + 48, 4), 2);
    first  = tb_host_read(pasid, suspended.continuation + 64, 8);
    second = tb_host_read(pasid, suspended.continuation + 72, 8);
    expect_equal("positions against emitted", first + second, 20000);

    tb_host_write(pasid, suspended.continuation + 64, first + second - 2, 8);
    tb_host_write(pasid, suspended.continuation + 72, 2, 8);
    resume_job(1, 0, suspended, 32769 * 16, bad, index);
    expect_signal(1, bad, -CodeInvalidDescriptor);
    reg_read(queue_reg(0, QwHeld), value);
    expect_equal("HELD of queue 0 after the refused resume", value, 1);

    tb_host_write(pasid, suspended.continuation + 64, first, 8);
    tb_host_write(pasid, suspended.continuation + 72, second, 8);
    resume_job(2, 0, suspended, 32769 * 16, good, index);
    expect_signal(2, good, 0);
    drain();
    collect_log();
    expect_log_entry(1, CodeInvalidDescriptor, 0, suspended.descriptor);
    if (log_entries.size() != 0) fail($sformatf("%0d unexpected error log entries", log_entries.size()));
  endtask

  // =============================================================================
  // JOIN resume
  // =============================================================================

  // Saved partition of a JOIN continuation, for the log only
  function string saved_partition(input int pasid, input job_t job);
    longint walk;
    walk = tb_host_read(pasid, job.continuation + 56, 4);
    return $sformatf("level %0d, partition %0d.%0d", (walk >> 20) & 1 ? 2 : 1, walk & 'h3FF,
                     (walk >> 10) & 'h3FF);
  endfunction

  task timed_resume(input int q, input int origin, input job_t suspended, input longint out_bytes,
                    input longint expected, input string label, output job_t job);
    longint start;
    int     index;
    start = vif.cycle;
    resume_job(q, origin, suspended, out_bytes, job, index);
    expect_signal(q, job, expected);
    $display("%s: %0d cycles", label, vif.cycle - start);
  endtask

  // Watch slots 0 and 1 cover the key columns of the build and probe sides
  task watch_join_tables(input int pasid, input job_t job);
    tb_watch(0, pasid, tb_host_read(pasid, job.descriptor + 128, 8),
             tb_host_read(pasid, job.descriptor + 64, 8) * 64);
    tb_watch(1, pasid, tb_host_read(pasid, job.descriptor + 320, 8),
             tb_host_read(pasid, job.descriptor + 256, 8) * 64);
  endtask

  // 1,000 build rows on chip and 3,699 pairs, suspended five times in its
  // probe pass, once with a region that holds no record
  task test_join_resume_chain();
    job_t   fresh;
    job_t   job;
    job_t   next_job;
    longint regions[5] = '{16 * 800, 16 * 800, 8, 16 * 800, 1 << 20};
    longint signals[5] = '{2, 2, 2, 2, 0};
    longint start;
    int     index;
    setup_queues(1, 4);
    prepare_join(0, "join_resume_small_build", "join_resume_small_probe", JoinInner, 1 << 20,
                 fresh);
    start = vif.cycle;
    submit(0, job_packet(PktJoin, 0, fresh), 1, index);
    expect_signal(0, fresh, 0);
    $display("fresh join: %0d cycles", vif.cycle - start);

    prepare_join(0, "join_resume_small_build", "join_resume_small_probe", JoinInner, 16 * 800,
                 job);
    start = vif.cycle;
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    expect_signal(0, job, 2);
    $display("suspended join: %0d cycles", vif.cycle - start);
    foreach (regions[i]) begin
      timed_resume(0, 0, job, regions[i], signals[i], $sformatf("resume %0d", i), next_job);
      job = next_job;
    end
    drain();
  endtask

  // 13,200 build rows of 64-byte keys in four partitions, with 1,681, 1,615,
  // 1,578 and 1,677 pairs. The regions end in partitions 1 and 3, and no
  // resumed packet reads the tables again.
  task test_join_resume_partitions();
    job_t   fresh;
    job_t   job;
    job_t   next_job;
    longint regions[2] = '{16 * 2500, 1 << 20};
    longint signals[2] = '{2, 0};
    longint start;
    int     index;
    int     pasid;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    prepare_join(0, "join_resume_build", "join_resume_probe", JoinInner, 1 << 20, fresh);
    start = vif.cycle;
    submit(0, job_packet(PktJoin, 0, fresh), 1, index);
    expect_signal(0, fresh, 0);
    $display("fresh join: %0d cycles", vif.cycle - start);

    prepare_join(0, "join_resume_build", "join_resume_probe", JoinInner, 16 * 2500, job);
    start = vif.cycle;
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    expect_signal(0, job, 2);
    $display("suspended join: %0d cycles, saved at %s", vif.cycle - start,
             saved_partition(pasid, job));
    foreach (regions[i]) begin
      watch_join_tables(pasid, job);
      timed_resume(0, 0, job, regions[i], signals[i], $sformatf("resume %0d", i), next_job);
      if (tb_watch_beats(0, 0) != 0 || tb_watch_beats(1, 0) != 0) begin
        fail($sformatf("resume %0d read %0d build and %0d probe table beats", i,
                       tb_watch_beats(0, 0), tb_watch_beats(1, 0)));
      end
      if (signals[i] == 2) $display("resume %0d saved at %s", i, saved_partition(pasid, next_job));
      job = next_job;
    end
    drain();
  endtask

  // The partitioned JOIN of queue 0 is resumed through queue 2 while queue 1
  // is aborted with a sort in flight, then again through queue 0
  task test_join_resume_after_abort();
    job_t suspended;
    job_t victim;
    job_t middle;
    job_t last;
    int   index;
    setup_queues(3, 4, 1);
    prepare_join(0, "join_resume_build", "join_resume_probe", JoinInner, 16 * 2500, suspended);
    submit(0, job_packet(PktJoin, 0, suspended), 1, index);
    expect_signal(0, suspended, 2);
    sort_case("sort_multirun_fence", 1, -1, 0, victim, index);
    wait_cycles(4000);
    expect_equal("sort still running at the abort", tb_host_read(1, victim.completion, 8), 1);
    tb_abort(1);
    reg_write(queue_reg(1, QwCtrl), 2);
    resume_job(2, 0, suspended, 16 * 2500, middle, index);
    expect_signal(1, victim, -CodeAborted);
    expect_signal(2, middle, 2);
    resume_job(0, 0, middle, 1 << 20, last, index);
    expect_signal(0, last, 0);
    drain();
  endtask

  // A partitioned JOIN suspended in partition 0. One RESUME finds the end of
  // the level 1 build region at 0 and another a partition index past the
  // four partitions. Both end with INVALID_DESCRIPTOR and leave HELD of
  // queue 0 at 1, and the repaired record then resumes.
  task test_join_resume_bad_continuation();
    job_t        suspended;
    job_t        bad       [2];
    job_t        good;
    logic [31:0] value;
    longint      region_end;
    longint      walk;
    int          index;
    setup_queues(4, 4, 1);
    prepare_join(0, "join_resume_build", "join_resume_probe", JoinInner, 16 * 100, suspended);
    submit(0, job_packet(PktJoin, 0, suspended), 1, index);
    expect_signal(0, suspended, 2);
    region_end = tb_host_read(1, suspended.continuation + 36, 4);
    walk       = tb_host_read(1, suspended.continuation + 56, 4);

    tb_host_write(1, suspended.continuation + 36, 0, 4);
    resume_job(1, 0, suspended, 1 << 20, bad[0], index);
    void'(tb_fail_job(1, index, CodeInvalidDescriptor));
    expect_signal(1, bad[0], -CodeInvalidDescriptor);
    tb_host_write(1, suspended.continuation + 36, region_end, 4);
    tb_host_write(1, suspended.continuation + 56, (walk & ~'h3FF) | 4, 4);
    resume_job(2, 0, suspended, 1 << 20, bad[1], index);
    void'(tb_fail_job(2, index, CodeInvalidDescriptor));
    expect_signal(2, bad[1], -CodeInvalidDescriptor);
    reg_read(queue_reg(0, QwHeld), value);
    expect_equal("HELD of queue 0 after two refused resumes", value, 1);

    tb_host_write(1, suspended.continuation + 56, walk, 4);
    resume_job(3, 0, suspended, 1 << 20, good, index);
    expect_signal(3, good, 0);
    drain();
    collect_log();
    expect_log_entry(1, CodeInvalidDescriptor, 0, suspended.descriptor);
    expect_log_entry(2, CodeInvalidDescriptor, 0, suspended.descriptor);
    if (log_entries.size() != 0) fail($sformatf("%0d unexpected error log entries", log_entries.size()));
  endtask
