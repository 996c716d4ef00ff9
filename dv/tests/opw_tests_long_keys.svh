  // =============================================================================
  // opw_tests_long_keys.svh : 64-byte string keys with shared prefixes
  // =============================================================================

  // =============================================================================
  // Shared steps
  // =============================================================================

  function int compare_keys(input bit [7:0] left[], input bit [7:0] right[]);
    foreach (left[i]) begin
      if (left[i] < right[i]) return -1;
      if (left[i] > right[i]) return 1;
    end
    return 0;
  endfunction

  // The regions, read in order, must hold every row exactly once, in
  // non-decreasing key order, and equal keys in ascending row ID order
  task check_sorted_regions(input int pasid, input job_t regions[$], input longint table_rows,
                            input int record_bytes, input string label);
    bit     [7:0] previous    [];
    bit     [7:0] current     [];
    bit           seen        [];
    longint       previous_row = -1;
    longint       total = 0;
    int           key_length = record_bytes - 8;
    bit           broken = 0;
    previous = new[key_length];
    current  = new[key_length];
    seen     = new[table_rows];

    foreach (regions[r]) begin
      longint rows = tb_host_read(pasid, regions[r].completion + 16, 8);
      for (longint i = 0; i < rows && !broken; i++) begin
        longint record = regions[r].output_base + i * record_bytes;
        longint row = tb_host_read(pasid, record + key_length, 8);
        int     order;
        for (int b = 0; b < key_length; b++) current[b] = 8'(tb_host_read(pasid, record + b, 1));
        order = total == 0 ? -1 : compare_keys(previous, current);
        if (row < 0 || row >= table_rows || seen[row]) begin
          fail($sformatf("%s: region %0d record %0d holds row ID %0d twice or out of range",
                         label, r, i, row));
          broken = 1;
        end else if (order > 0) begin
          fail($sformatf("%s: region %0d record %0d (row %0d) has a key below row %0d before it",
                         label, r, i, row, previous_row));
          broken = 1;
        end else if (order == 0 && row < previous_row) begin
          fail($sformatf("%s: region %0d record %0d, equal keys of rows %0d and %0d not stable",
                         label, r, i, previous_row, row));
          broken = 1;
        end else begin
          seen[row] = 1;
        end
        previous = current;
        previous_row = row;
        total++;
      end
    end
    if (!broken) expect_equal({label, ": records over all regions"}, total, table_rows);
  endtask

  task random_latency();
    tb_set_latency($urandom_range(20, 600), $urandom_range(20, 600), $urandom_range(0, 20));
    $display("latency %0d/%0d stall %0d%% at cycle %0d", tb_latency(0), tb_latency(1),
             tb_latency(2), vif.cycle);
  endtask

  // =============================================================================
  // SORT
  // =============================================================================

  // Two runs of 6,144 and 356 records and a merge pass. Column 0 mixes keys
  // that share 8, 9, 32, 63 and 64 bytes, column 1 is one repeated key.
  // Orders 0 and 1 sort column 0 ascending with nulls first and descending
  // with nulls last, order 2 sorts column 1.
  task sort_long_orders(input int first, input int last);
    table_t table_value;
    key_t   keys        [4];
    key_t   sort_keys   [4];
    int     num_keys;
    job_t   jobs        [3];
    job_t   single      [$];
    int     record_bytes[3];
    int     index;
    int     pasid;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    load_table("sort_long_prefix", pasid, table_value, keys, num_keys);

    for (int order = first; order <= last; order++) begin
      sort_keys = keys;
      sort_keys[0].descending = order == 1;
      sort_keys[0].nulls_last = order == 1;
      if (order == 2) sort_keys[0].column = 1;
      record_bytes[order] = key_bytes(table_value, sort_keys, num_keys) + 8;
      prepare_sort(pasid, table_value, sort_keys, num_keys, table_value.rows * record_bytes[order],
                   jobs[order]);
      submit(0, job_packet(PktSort, 0, jobs[order]), 1, index);
    end

    for (int order = first; order <= last; order++) begin
      expect_signal(0, jobs[order], 0);
      single.delete();
      single.push_back(jobs[order]);
      check_sorted_regions(pasid, single, table_value.rows, record_bytes[order],
                           $sformatf("sort %0d", order));
    end
    drain();
  endtask

  task test_sort_long_prefix();
    sort_long_orders(0, 1);
  endtask

  task test_sort_long_equal();
    sort_long_orders(2, 2);
  endtask

  // The merge pass suspends four times, once into a region too small for one
  // record. Queue 1 is aborted with a sort in flight and the third RESUME
  // goes through queue 2 while the abort drains.
  task test_sort_long_merge_resume();
    table_t table_value;
    key_t   keys        [4];
    int     num_keys;
    job_t   regions     [$];
    job_t   job;
    job_t   next_job;
    job_t   victim;
    int     record_bytes;
    longint sizes       [2];
    int     index;
    int     pasid;
    setup_queues(3, 4, 1);
    pasid = ring_pasid[0];
    void'($urandom(seed));
    load_table("sort_long_prefix", pasid, table_value, keys, num_keys);
    keys[0].descending = 1;
    keys[0].nulls_last = 1;
    record_bytes = key_bytes(table_value, keys, num_keys) + 8;

    random_latency();
    prepare_sort(pasid, table_value, keys, num_keys, 1500 * record_bytes, job);
    submit(0, job_packet(PktSort, 0, job), 1, index);
    expect_signal(0, job, 2);
    regions.push_back(job);

    // Resumes through the origin queue
    sizes = '{1000 * record_bytes + 50, 40};
    foreach (sizes[i]) begin
      random_latency();
      resume_job(0, 0, job, sizes[i], next_job, index);
      expect_signal(0, next_job, 2);
      regions.push_back(next_job);
      job = next_job;
    end

    // Resume while another queue aborts
    sort_case("sort_multirun_fence", 1, -1, 0, victim, index);
    wait_cycles(4000);
    expect_equal("sort still running at the abort", tb_host_read(pasid, victim.completion, 8), 1);
    tb_abort(1);
    reg_write(queue_reg(1, QwCtrl), 2);
    random_latency();
    resume_job(2, 0, job, 1500 * record_bytes, next_job, index);
    expect_signal(1, victim, -CodeAborted);
    expect_signal(2, next_job, 2);
    regions.push_back(next_job);
    job = next_job;

    random_latency();
    resume_job(0, 0, job, table_value.rows * record_bytes, next_job, index);
    expect_signal(0, next_job, 0);
    regions.push_back(next_job);
    check_sorted_regions(pasid, regions, table_value.rows, record_bytes, "merge resume");
    drain();
  endtask

  // =============================================================================
  // PARTITION and JOIN
  // =============================================================================

  // Keys share 9 or 63 bytes, and every build side has nulls
  task test_join_long_prefix();
    job_t jobs[$];
    setup_queues(2, 4);
    join_all_types(0, "join_prefix9_build", "join_prefix9_probe", 1 << 20, jobs);
    join_all_types(1, "join_prefix63_build", "join_prefix63_probe", 1 << 20, jobs);
    for (int i = 0; i < 5; i++) expect_done(0, jobs[i], 0);
    for (int i = 5; i < 10; i++) expect_done(1, jobs[i], 0);
    drain();
  endtask

  // Half the build keys have a twin of equal hash, so probes meet fingerprint
  // matches that the full-key compare must refuse
  task test_join_long_fingerprint_twins();
    job_t jobs[$];
    setup_queues(1, 4);
    join_all_types(0, "join_twins_build", "join_twins_probe", 1 << 20, jobs);
    foreach (jobs[i]) expect_done(0, jobs[i], 0);
    drain();
  endtask

  // Radix mode puts every 63-byte prefix key into one partition
  task test_partition_long_prefix();
    job_t  jobs [$];
    job_t  job;
    int    index;
    string names[2] = '{"join_prefix9_build", "join_prefix63_build"};
    setup_queues(1, 4);
    foreach (names[n]) begin
      for (int mode = 0; mode < 2; mode++) begin
        prepare_partition_case(0, names[n], mode ? 10 : 6, mode, 16384 + 400 * 80 + 1024 * 64, job);
        submit(0, job_packet(PktPartition, 0, job), 1, index);
        jobs.push_back(job);
      end
    end
    prepare_partition_case(0, "sort_long_prefix", 4, 1, 1024 + 6500 * 80 + 16 * 64, job);
    submit(0, job_packet(PktPartition, 0, job), 1, index);
    jobs.push_back(job);
    foreach (jobs[i]) expect_done(0, jobs[i], 0);
    drain();
  endtask

  // The build side is above the on-chip limit, so the JOIN is partitioned and
  // the rate is taken over the cycles in which a probe pass runs
  task perf_join_long_prefix();
    job_t   job;
    int     index;
    longint start;
    longint probe_start;
    longint probe_cycles;
    longint probes;
    real    rate;
    setup_queues(1, 4);
    prepare_join(0, "perf_join_long_build", "perf_join_long_probe", JoinInner, 64'd1 << 23, job);
    probes = tb_host_read(ring_pasid[0], job.descriptor + 256, 8);
    start = vif.cycle;
    probe_start = vif.probe_pass_cycles;
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    expect_signal(0, job, 0);
    probe_cycles = vif.probe_pass_cycles - probe_start;
    rate = real'(probes) / real'(probe_cycles);
    $display("PERF probe 64-byte keys, 16-byte prefix: job %0d cycles, probe passes %0d cycles for %0d probes, %0.2f probes a cycle",
             vif.cycle - start, probe_cycles, probes, rate);
    if (rate < 0.5) fail("probe 64-byte keys, 16-byte prefix: probe passes below 0.5 probes a cycle");
    drain();
  endtask
