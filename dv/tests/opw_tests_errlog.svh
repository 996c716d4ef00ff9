  // =============================================================================
  // opw_tests_errlog.svh : Error log entries of jobs and their records
  // =============================================================================

  // =============================================================================
  // Shared steps
  // =============================================================================

  // Compares the collected entries with the model's entries from index first
  // on. Entries of one queue must be in the model's order.
  task expect_model_log(input int first);
    for (int i = first; i < int'(tb_model_log(-1, 0)); i++) begin
      expect_log_entry(int'(tb_model_log(i, 0)), int'(tb_model_log(i, 1)), int'(tb_model_log(i, 2)),
                       tb_model_log(i, 3));
    end
  endtask

  task expect_log_count(input string name, input logic [31:0] expected);
    logic [31:0] value;
    reg_read(RegErrlogCount, value);
    expect_equal(name, value, expected);
  endtask

  // JOIN on queue q whose filter program has an unknown operator
  task bad_filter_join(input int q, output job_t job);
    int     index;
    longint filter_program;
    int     pasid = ring_pasid[q];
    filter_program = new_program(pasid);
    write_predicate(pasid, filter_program, 0, 0, KindUnsigned, 7, 0, 0, 64);
    prepare_join(q, "join_dup_build", "join_dup_probe", JoinInner, 1 << 20, job);
    attach_filter(pasid, job, filter_program, 1, 0);
    tb_error_range(pasid, job.completion, 64);
    submit(q, job_packet(PktJoin, 0, job), 1, index);
  endtask

  // =============================================================================
  // Job error and completion record error
  // =============================================================================

  // A job error and an error response on the record write give two entries,
  // the job error first. A job without an error gives the record entry alone.
  task test_errlog_job_and_record();
    table_t table_value;
    key_t   keys       [4];
    int     num_keys;
    job_t   join_job   [2];
    job_t   sort_job;
    int     index;
    int     pasid = 1;
    setup_queues(3, 4, 1);

    bad_filter_join(0, join_job[0]);
    load_table("sort_random_small", pasid, table_value, keys, num_keys);
    prepare_sort(pasid, table_value, keys, num_keys, table_value.rows * 16, sort_job);
    tb_error_range(pasid, sort_job.completion, 64);
    submit(1, job_packet(PktSort, 0, sort_job), 1, index);
    drain();

    // Counters and cause for three entries of two jobs
    expect_log_count("ERRLOG_COUNT after two failed records", 3);
    expect_register("PERF_RETIRED after two jobs", RegPerfRetired, 2);
    expect_register("IRQ_STATUS after two failed records", RegIrqStatus, 32'h1);
    collect_log();
    expect_model_log(0);
    if (log_entries.size() != 0) fail($sformatf("%0d unexpected error log entries", log_entries.size()));
    if (tb_model_log(-1, 0) != 3) fail($sformatf("model gives %0d entries", tb_model_log(-1, 0)));
    reg_write(RegIrqStatus, 32'hF);

    // With 15 entries held, the job error takes the last place and the record
    // error finds the log full
    for (int i = 1; i <= 15; i++) ring_doorbell(3, i);
    wait_cycles(16);
    expect_log_count("ERRLOG_COUNT after 15 dropped doorbells", 15);
    bad_filter_join(2, join_job[1]);
    drain();
    expect_log_count("ERRLOG_COUNT after the overflow", 32'h8000_0010);
    expect_register("IRQ_STATUS after the overflow", RegIrqStatus, 32'h3);
    expect_register("PERF_RETIRED after three jobs", RegPerfRetired, 3);
    for (int i = 1; i <= 15; i++) expect_log(3, CodeBadDoorbell, i, 0);
    expect_log(2, int'(tb_model_log(3, 1)), int'(tb_model_log(3, 2)), tb_model_log(3, 3));
    expect_log_count("ERRLOG_COUNT after 16 pops", 0);
    if (tb_model_log(-1, 0) != 5) fail($sformatf("model gives %0d entries", tb_model_log(-1, 0)));
  endtask

  // =============================================================================
  // Filter program bursts
  // =============================================================================

  // The sixteen IN constants of 8 bytes start 64 bytes below a 4 KiB boundary,
  // so they are read in two bursts of one beat. Queue 0 gets an error on the
  // first burst and queue 1 on the second.
  task test_errlog_program_burst();
    table_t table_value;
    key_t   keys          [4];
    int     num_keys;
    job_t   job           [2];
    longint filter_program[2];
    longint failing       [2];
    int     index;
    int     pasid = 1;
    setup_queues(2, 4, 1);
    load_table("sort_random_small", pasid, table_value, keys, num_keys);
    for (int q = 0; q < 2; q++) begin
      filter_program[q] = tb_alloc(pasid, 8192);
      tb_host_fill(pasid, filter_program[q], 8192, 0);
      write_predicate(pasid, filter_program[q], 0, 0, KindUnsigned, OpIn, 0, 16, 4032);
      failing[q] = filter_program[q] + (q == 0 ? 4032 : 4096);
      tb_error_range(pasid, failing[q], 64);
      prepare_sort(pasid, table_value, keys, num_keys, table_value.rows * 16, job[q]);
      attach_filter(pasid, job[q], filter_program[q], 1, 0);
      submit(q, job_packet(PktSort, 0, job[q]), 1, index);
    end
    for (int q = 0; q < 2; q++) expect_signal(q, job[q], -CodeMemoryError);
    drain();
    collect_log();
    for (int q = 0; q < 2; q++) begin
      if (!is_error_burst(failing[q])) fail($sformatf("no error response at 0x%0h", failing[q]));
      expect_log_entry(q, CodeMemoryError, 0, failing[q]);
    end
    if (log_entries.size() != 0) fail($sformatf("%0d unexpected error log entries", log_entries.size()));
  endtask
