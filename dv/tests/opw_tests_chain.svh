  // =============================================================================
  // opw_tests_chain.svh : Hash-join chains that continue in the scratch region
  // =============================================================================

  // Chain reads (read ID 3) must be seen and must stay inside the scratch region
  task check_chain_reads(input job_t job);
    longint scratch_size = tb_host_read(ring_pasid[0], job.descriptor + 16, 8);
    $display("chain reads issued: %0d, addresses 0x%0h to 0x%0h", tb_ar_count(3),
             tb_ar_span(3, 1), tb_ar_span(3, 2));
    if (tb_ar_count(3) == 0) begin
      fail("no chain read (read ID 3) was issued");
    end else if (tb_ar_span(3, 1) < job.scratch ||
                 tb_ar_span(3, 2) > job.scratch + scratch_size) begin
      fail($sformatf("chain reads from 0x%0h to 0x%0h leave the scratch region 0x%0h + 0x%0h",
                     tb_ar_span(3, 1), tb_ar_span(3, 2), job.scratch, scratch_size));
    end
  endtask

  // 13,160 build rows of one 64-byte key are above the on-chip limit of
  // 13,107 and no hash bit can split them, so their partition chains the
  // excess in the scratch region. Eight other build keys and nine other probe
  // rows give unmatched rows on both sides. A semi or anti probe may stop at
  // its first match, so it need not read the chain.
  task test_join_chain_type(input int join_type);
    job_t job;
    int   index;
    setup_queues(1, 4);
    prepare_join(0, "chain_one_key_build", "chain_one_key_probe", join_type, 1 << 20, job);
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    expect_done(0, job, 0);
    if (join_type <= 2) check_chain_reads(job);
    drain();
  endtask

  // Two 64-byte keys whose hashes differ only in bit 0 alternate over 13,208
  // build rows, so one partition holds both and their chain lines in memory
  // alternate. A probe burst that ends at a line of one key also reads lines
  // of the other.
  task test_join_chain_interleave(input int join_type);
    job_t job;
    int   index;
    setup_queues(1, 4);
    prepare_join(0, "chain_pair_build", "chain_pair_probe", join_type, 1 << 20, job);
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    expect_done(0, job, 0);
    check_chain_reads(job);
    drain();
  endtask

  // The first chain burst of the probe answers with an error on its first
  // line. Its data returns at least the read latency after the AR, so the
  // error is in place before the beat is served.
  task test_join_chain_read_error();
    job_t   job;
    job_t   other;
    int     index;
    int     other_index;
    longint guard = 0;
    setup_queues(2, 4, 1);
    prepare_join(0, "chain_one_key_build", "chain_one_key_probe", JoinInner, 1 << 20, job);
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    while (tb_ar_count(3) == 0 && tb_host_read(1, job.completion, 8) == 1 &&
           guard < timeout_cycles) begin
      step();
      guard++;
    end
    if (tb_ar_count(3) == 0) begin
      fail("no chain read seen before the join ended");
      return;
    end
    tb_error_range(1, tb_ar_span(3, 0), 64);
    void'(tb_fail_job(0, index, CodeMemoryError));
    prepare_join(1, "join_dup_build", "join_dup_probe", JoinInner, 1 << 20, other);
    submit(1, job_packet(PktJoin, 0, other), 1, other_index);
    expect_done(0, job, -CodeMemoryError);
    expect_done(1, other, 0);
    drain();
    collect_log();
    expect_log_entry(0, CodeMemoryError, index, -1);
    if (log_entries.size() != 0) fail($sformatf("%0d unexpected error log entries", log_entries.size()));
  endtask
