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
