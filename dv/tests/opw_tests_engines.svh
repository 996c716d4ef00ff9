  // =============================================================================
  // opw_tests_engines.svh : JOIN, PARTITION and filter tests
  // =============================================================================

  // =============================================================================
  // Shared steps
  // =============================================================================

  typedef struct {
    int     queue;
    int     code;
    int     index;
    longint addr;
  } log_entry_t;

  log_entry_t log_entries[$];

  // Pops every error log entry into log_entries
  task collect_log();
    logic [31:0] count;
    logic [31:0] value;
    log_entry_t  entry;
    reg_read(RegErrlogCount, count);
    for (int i = 0; i < int'(count[7:0]); i++) begin
      reg_read(RegErrlogInfo, value);
      entry.queue = int'(value[5:0]);
      entry.code  = int'(value[31:16]);
      reg_read(RegErrlogIndex, value);
      entry.index = int'(value);
      reg_read(RegErrlogAddrLo, value);
      entry.addr = longint'(value);
      reg_read(RegErrlogAddrHi, value);
      entry.addr[63:32] = value;
      log_entries.push_back(entry);
      reg_write(RegErrlogPop, 0);
    end
  endtask

  function bit is_error_burst(input longint addr);
    for (int i = 0; i < tb_error_burst_count() && i < 256; i++)
      if (tb_error_burst_addr(i) == addr) return 1;
    return 0;
  endfunction

  // Address -1 stands for the AxADDR of any burst that got an error response
  task expect_log_entry(input int q, input int code, input int index, input longint addr);
    int found = -1;
    foreach (log_entries[i]) if (found < 0 && log_entries[i].queue == q) found = i;
    if (found < 0) begin
      fail($sformatf("no error log entry for queue %0d (code %0d)", q, code));
      return;
    end
    expect_equal($sformatf("queue %0d log code", q), log_entries[found].code, code);
    expect_equal($sformatf("queue %0d log packet index", q), log_entries[found].index, index);
    if (addr == -1) begin
      if (!is_error_burst(log_entries[found].addr))
        fail($sformatf("queue %0d log address 0x%0h is no burst that got an error response", q,
                       log_entries[found].addr));
    end else begin
      expect_equal($sformatf("queue %0d log address", q), log_entries[found].addr, addr);
    end
    log_entries.delete(found);
  endtask

  task write_predicate(input int pasid, input longint filter_program, input int i, input int column,
                       input int kind, input int op, input int flags, input int count,
                       input int const_offset);
    write_bytes(pasid, filter_program + 8 * i, '{
                byte'(column),
                byte'(kind),
                byte'(op),
                byte'(flags),
                byte'(count),
                8'd0,
                byte'(const_offset[7:0]),
                byte'(const_offset[15:8])
                });
  endtask

  task attach_filter(input int pasid, input job_t job, input longint filter_program, input int count,
                     input int tree);
    tb_host_write(pasid, job.descriptor + 5, count, 1);
    tb_host_write(pasid, job.descriptor + 6, tree, 1);
    tb_host_write(pasid, job.descriptor + 24, filter_program, 8);
  endtask

  function longint new_program(input int pasid);
    longint filter_program = tb_alloc(pasid, 4096);
    tb_host_fill(pasid, filter_program, 4096, 0);
    return filter_program;
  endfunction

  // Waits for the completion record and checks its signal
  task expect_done(input int q, input job_t job, input longint expected);
    expect_signal(q, job, expected);
  endtask

  // =============================================================================
  // JOIN
  // =============================================================================

  task join_all_types(input int q, input string build_name, input string probe_name,
                      input longint out_bytes, inout job_t jobs[$]);
    job_t job;
    int   index;
    for (int t = 0; t < 5; t++) begin
      prepare_join(q, build_name, probe_name, t, out_bytes, job);
      submit(q, job_packet(PktJoin, 0, job), 1, index);
      jobs.push_back(job);
    end
  endtask

  task test_join_duplicates();
    job_t jobs[$];
    setup_queues(1, 4);
    join_all_types(0, "join_dup_build", "join_dup_probe", 1 << 20, jobs);
    foreach (jobs[i]) expect_done(0, jobs[i], 0);
    drain();
  endtask

  task test_join_empty_sides();
    job_t jobs[$];
    setup_queues(2, 4);
    join_all_types(0, "sort_empty", "join_probe", 1 << 20, jobs);
    join_all_types(1, "join_build", "sort_empty", 1 << 20, jobs);
    for (int i = 0; i < 5; i++) expect_done(0, jobs[i], 0);
    for (int i = 5; i < 10; i++) expect_done(1, jobs[i], 0);
    drain();
  endtask

  // One pair that matches and one that most likely does not
  task test_join_single_rows();
    job_t jobs[$];
    setup_queues(2, 4);
    join_all_types(0, "join_single", "join_single", 4096, jobs);
    join_all_types(1, "join_single", "sort_single_row", 4096, jobs);
    for (int i = 0; i < 5; i++) expect_done(0, jobs[i], 0);
    for (int i = 5; i < 10; i++) expect_done(1, jobs[i], 0);
    drain();
  endtask

  // 64-byte keys that share their first 8 bytes
  task test_join_string_keys();
    job_t jobs[$];
    setup_queues(1, 4);
    join_all_types(0, "join_string_build", "join_string_probe", 1 << 20, jobs);
    foreach (jobs[i]) expect_done(0, jobs[i], 0);
    drain();
  endtask

  // -0.0 meets +0.0 and NaN meets NaN, nulls only on the probe side
  task test_join_float_zero();
    job_t jobs[$];
    setup_queues(1, 4);
    join_all_types(0, "join_float_build", "join_float_probe", 1 << 22, jobs);
    foreach (jobs[i]) expect_done(0, jobs[i], 0);
    drain();
  endtask

  // Build side filtered on column 1, probe side on its own column 1
  task test_join_filter();
    job_t   job     [3];
    int     types   [3] = '{JoinInner, 2, 4};
    int     index;
    int     pasid;
    longint filter_program;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    filter_program = new_program(pasid);
    write_predicate(pasid, filter_program, 0, 1, KindUnsigned, OpLt, 0, 0, 64);
    write_predicate(pasid, filter_program, 1, 1, KindUnsigned, OpIn, 2, 3, 72);
    write_predicate(pasid, filter_program, 2, 0, KindUnsigned, OpGe, 2, 0, 96);
    write_bytes(pasid, filter_program + 64, '{8'h00, 8'h00, 8'h00, 8'h06});
    write_bytes(pasid, filter_program + 72, '{8'h00, 8'h00, 8'h00, 8'h01});
    write_bytes(pasid, filter_program + 80, '{8'h00, 8'h00, 8'h00, 8'h04});
    write_bytes(pasid, filter_program + 88, '{8'h00, 8'h00, 8'h00, 8'h07});
    write_bytes(pasid, filter_program + 96, '{8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h0A});
    for (int i = 0; i < 3; i++) begin
      prepare_join(0, "join_dup_build", "join_dup_probe", types[i], 1 << 20, job[i]);
      attach_filter(pasid, job[i], filter_program, 3, 8'h00);
      submit(0, job_packet(PktJoin, 0, job[i]), 1, index);
    end
    for (int i = 0; i < 3; i++) expect_done(0, job[i], 0);
    drain();
  endtask

  // 13,108 equal 64-byte keys are above the on-chip limit of 13,107, and no
  // hash bit can split them, so the excess must go to chains in memory.
  task test_join_chain_spill();
    job_t jobs[$];
    job_t job;
    int   index;
    setup_queues(1, 4);
    prepare_join(0, "join_spill_build", "join_spill_probe", JoinInner, 1 << 20, job);
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    jobs.push_back(job);
    prepare_join(0, "join_spill_build", "join_spill_probe", 3, 4096, job);
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    jobs.push_back(job);
    foreach (jobs[i]) expect_done(0, jobs[i], 0);
    $display("chain reads issued: %0d", tb_ar_count(3));
    drain();
  endtask

  task test_join_chain_error();
    job_t   job;
    job_t   other;
    int     index;
    longint scratch_size;
    setup_queues(2, 4);
    prepare_join(0, "join_spill_build", "join_spill_probe", JoinInner, 1 << 20, job);
    scratch_size = tb_host_read(ring_pasid[0], job.descriptor + 16, 8);
    tb_error_range(ring_pasid[0], job.scratch, scratch_size);
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    prepare_join(1, "join_dup_build", "join_dup_probe", JoinInner, 1 << 20, other);
    submit(1, job_packet(PktJoin, 0, other), 1, index);
    expect_done(0, job, -CodeMemoryError);
    expect_done(1, other, 0);
    drain();
    collect_log();
    expect_log_entry(0, CodeMemoryError, 0, -1);
  endtask

  // Queue 0 is aborted once chain reads (read ID 3) are on the port, while a
  // barrier of queue 1 waits on its signal
  task test_join_abort_chain_barrier();
    job_t   job;
    longint barrier;
    longint guard = 0;
    int     index;
    setup_queues(2, 4, 1);
    new_completion(1, barrier);
    prepare_join(0, "join_spill_build", "join_spill_probe", JoinInner, 1 << 20, job);
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    submit(1, barrier_packet(PktBarrierAnd, 0, job.completion, 0, 0, 0, 0, barrier), 1, index);
    while (tb_ar_count(3) == 0 && tb_host_read(1, job.completion, 8) == 1 &&
           guard < timeout_cycles) begin
      step();
      guard++;
    end
    if (tb_ar_count(3) == 0) fail("no chain read seen before the join ended");
    tb_abort(0);
    reg_write(queue_reg(0, QwCtrl), 2);
    expect_done(0, job, -CodeAborted);
    expect_value(1, barrier, -CodeBarrierFailed);
    drain();
  endtask

  // 100,000 copies of one 8-byte key stay in one partition at both levels,
  // and nearly all of them are chained in the smallest scratch region that
  // the job may be given
  task test_join_dup_key_chain_area();
    job_t job;
    int   index;
    setup_queues(1, 4);
    prepare_join(0, "join_dup_key_build", "join_single", JoinInner, 1 << 21, job);
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    expect_done(0, job, 0);
    drain();
  endtask

  // =============================================================================
  // PARTITION
  // =============================================================================

  task prepare_partition_case(input int q, input string name, input int bits, input int mode,
                              input longint out_bytes, output job_t job);
    table_t table_value;
    table_t none = '{default: 0, column: '{default: '{default: 0}}};
    key_t   keys[4];
    int     num_keys;
    int     pasid = ring_pasid[q];
    load_table(name, pasid, table_value, keys, num_keys);
    job.descriptor   = tb_alloc(pasid, 512);
    job.output_size  = out_bytes;
    job.output_base  = tb_alloc(pasid, out_bytes + 64);
    job.scratch      = 0;
    job.continuation = tb_alloc(pasid, 512);
    new_completion(pasid, job.completion);
    tb_host_fill(pasid, job.output_base, out_bytes, 8'hA5);
    write_descriptor(pasid, job.descriptor, PktPartition, num_keys, keys, table_value, none, 0, 0, 0,
                     bits, mode);
  endtask

  task test_partition_bits();
    job_t jobs[$];
    job_t job;
    int   bits[3] = '{0, 1, 10};
    int   index;
    setup_queues(1, 4);
    for (int mode = 0; mode < 2; mode++) begin
      foreach (bits[b]) begin
        prepare_partition_case(0, "partition_input", bits[b], mode, 200_000, job);
        submit(0, job_packet(PktPartition, 0, job), 1, index);
        jobs.push_back(job);
      end
    end
    foreach (jobs[i]) expect_done(0, jobs[i], 0);
    drain();
  endtask

  task test_partition_one_bucket();
    job_t jobs[$];
    job_t job;
    int   index;
    setup_queues(1, 4);
    prepare_partition_case(0, "sort_all_equal", 10, 0, 3000 * 16 + 16384 + 64, job);
    submit(0, job_packet(PktPartition, 0, job), 1, index);
    jobs.push_back(job);
    prepare_partition_case(0, "sort_all_equal", 10, 1, 3000 * 16 + 16384 + 64, job);
    submit(0, job_packet(PktPartition, 0, job), 1, index);
    jobs.push_back(job);
    prepare_partition_case(0, "sort_all_equal", 1, 1, 3000 * 16 + 64 + 64, job);
    submit(0, job_packet(PktPartition, 0, job), 1, index);
    jobs.push_back(job);
    foreach (jobs[i]) expect_done(0, jobs[i], 0);
    drain();
  endtask

  task test_partition_empty();
    job_t jobs[$];
    job_t job;
    int   index;
    setup_queues(1, 4);
    prepare_partition_case(0, "sort_empty", 0, 0, 64, job);
    submit(0, job_packet(PktPartition, 0, job), 1, index);
    jobs.push_back(job);
    prepare_partition_case(0, "sort_empty", 10, 0, 16384, job);
    submit(0, job_packet(PktPartition, 0, job), 1, index);
    jobs.push_back(job);
    prepare_partition_case(0, "sort_empty", 4, 1, 256, job);
    submit(0, job_packet(PktPartition, 0, job), 1, index);
    jobs.push_back(job);
    foreach (jobs[i]) expect_done(0, jobs[i], 0);
    drain();
  endtask

  // The first beat of partition 0 (after a 256-byte header) answers with an error
  task test_partition_write_error();
    job_t job;
    job_t other;
    int   index;
    setup_queues(2, 4);
    prepare_partition_case(0, "partition_input", 4, 0, 200_000, job);
    tb_error_range(ring_pasid[0], job.output_base + 256, 64);
    submit(0, job_packet(PktPartition, 0, job), 1, index);
    prepare_partition_case(1, "partition_input", 4, 0, 200_000, other);
    submit(1, job_packet(PktPartition, 0, other), 1, index);
    expect_done(0, job, -CodeMemoryError);
    expect_done(1, other, 0);
    drain();
    collect_log();
    expect_log_entry(0, CodeMemoryError, 0, -1);
  endtask

  // Column 1 below 150 OR column 0 in the top quarter
  task test_partition_filter();
    job_t   job[2];
    int     index;
    int     pasid;
    longint filter_program;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    filter_program = new_program(pasid);
    write_predicate(pasid, filter_program, 0, 1, KindUnsigned, OpLt, 0, 0, 64);
    write_predicate(pasid, filter_program, 1, 0, KindUnsigned, OpGe, 0, 0, 72);
    write_bytes(pasid, filter_program + 64, '{8'h00, 8'd150});
    write_bytes(pasid, filter_program + 72, '{8'hC0});
    prepare_partition_case(0, "partition_input", 6, 1, 200_000, job[0]);
    attach_filter(pasid, job[0], filter_program, 2, 8'h01);
    prepare_partition_case(0, "partition_input", 3, 0, 200_000, job[1]);
    attach_filter(pasid, job[1], filter_program, 1, 8'h00);
    for (int i = 0; i < 2; i++) submit(0, job_packet(PktPartition, 0, job[i]), 1, index);
    for (int i = 0; i < 2; i++) expect_done(0, job[i], 0);
    drain();
  endtask

  // =============================================================================
  // Filter on SORT
  // =============================================================================

  // Raw -0.0, a NaN with a payload and +Inf of both float widths
  task write_float_specials(input int pasid, input longint va);
    tb_host_fill(pasid, va, 128, 0);
    tb_host_write(pasid, va + 0, 64'h0000_0000_8000_0000, 8);
    tb_host_write(pasid, va + 8, 64'h0000_0000_FFC0_0001, 8);
    tb_host_write(pasid, va + 16, 64'h0000_0000_7F80_0000, 8);
    tb_host_write(pasid, va + 64, 64'h8000_0000_0000_0000, 8);
    tb_host_write(pasid, va + 72, 64'hFFF8_0000_0000_0001, 8);
    tb_host_write(pasid, va + 80, 64'h7FF0_0000_0000_0000, 8);
  endtask

  // One SORT a kind and operator, each with a single predicate. Odd operators
  // are negated. Float constants include -0.0, a NaN and +Inf.
  task test_filter_kinds();
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    job_t   jobs[$];
    job_t   job;
    int     index;
    int     pasid;
    longint filter_program;
    longint specials;
    longint base;
    longint special_base;
    int     stride;
    int     width;
    int     kinds[5] = '{KindUnsigned, KindSigned, KindFloat32, KindFloat64, KindString};
    int     job_queue[$];
    int     job_op   [$];
    int     only_column = -1;
    int     only_op = -1;

    // One column or operator alone, to time a single case
    void'($value$plusargs("filter_column=%d", only_column));
    void'($value$plusargs("filter_op=%d", only_op));
    setup_queues(5, 4, 1);
    pasid = 1;
    load_table("filter_kinds", pasid, table_value, keys, num_keys);
    specials = tb_alloc(pasid, 4096);
    write_float_specials(pasid, specials);
    for (int column = 0; column < 5; column++) begin
      int kind = kinds[column];
      bit is_float = kind == KindFloat32 || kind == KindFloat64;
      base = table_value.column[column].base;
      stride = table_value.column[column].stride;
      width = table_value.column[column].width;
      special_base = specials + (kind == KindFloat64 ? 64 : 0);
      if (only_column >= 0 && column != only_column) continue;
      for (int op = OpEq; op <= OpIn; op++) begin
        int count = op == OpIn ? 16 : op == OpRange ? 2 : 1;
        if (only_op >= 0 && op != only_op) continue;
        filter_program = new_program(pasid);
        write_predicate(pasid, filter_program, 0, column, kind, op, op % 2, op == OpIn ? 16 : 0, 64);
        case (op)
          OpEq:
          tb_filter_constants(pasid, filter_program + 64, is_float ? special_base : base + 3 * stride, 8,
                              1, kind, width, 0);
          OpLt:
          tb_filter_constants(pasid, filter_program + 64, is_float ? special_base + 16 : base + 5 * stride,
                              8, 1, kind, width, 0);
          OpGt, OpGe:
          tb_filter_constants(pasid, filter_program + 64, is_float ? special_base + 8 : base + 8 * stride,
                              8, 1, kind, width, 0);
          OpRange:
          tb_filter_constants(pasid, filter_program + 64, base + 7 * stride, 2 * stride, 2, kind, width, 1);
          default:
          tb_filter_constants(pasid, filter_program + 64, base, stride, count, kind, width, 1);
        endcase
        prepare_sort(pasid, table_value, keys, num_keys, table_value.rows * 16, job);
        attach_filter(pasid, job, filter_program, 1, 0);
        submit(column, job_packet(PktSort, 0, job), 1, index);
        jobs.push_back(job);
        job_queue.push_back(column);
        job_op.push_back(op);
      end
    end
    foreach (jobs[i]) begin
      expect_done(job_queue[i], jobs[i], 0);
      $display("filter kind %0d operator %0d done at cycle %0d", kinds[job_queue[i]], job_op[i],
               vif.cycle);
    end
    drain();
  endtask

  // All rows rejected, none rejected, and all eight predicates in one tree
  task test_filter_all_none_tree();
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    job_t   job     [4];
    int     index;
    int     pasid;
    longint filter_program [4];
    longint base;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    load_table("filter_kinds", pasid, table_value, keys, num_keys);
    for (int i = 0; i < 4; i++) begin
      filter_program[i] = new_program(pasid);
      prepare_sort(pasid, table_value, keys, num_keys, table_value.rows * 16, job[i]);
    end

    // Key column below zero, then at or above zero
    write_predicate(pasid, filter_program[0], 0, 5, KindUnsigned, OpLt, 0, 0, 64);
    write_predicate(pasid, filter_program[1], 0, 5, KindUnsigned, OpGe, 0, 0, 64);
    attach_filter(pasid, job[0], filter_program[0], 1, 0);
    attach_filter(pasid, job[1], filter_program[1], 1, 0);

    // Eight predicates over every column, mixed AND and OR nodes
    for (int p = 0; p < 8; p++) begin
      int column = p % 6;
      int kind = column == 5 ? KindUnsigned : column;
      int width = table_value.column[column].width;
      base = table_value.column[column].base + (p + 20) * table_value.column[column].stride;
      write_predicate(pasid, filter_program[2], p, column, kind, p % 5, p / 4, 0, 64 + 64 * p);
      tb_filter_constants(pasid, filter_program[2] + 64 + 64 * p, base, 8, 1, kind, width, 0);
    end
    attach_filter(pasid, job[2], filter_program[2], 8, 8'h5A);

    // Same filter_program with only five predicates present
    attach_filter(pasid, job[3], filter_program[2], 5, 8'h36);
    for (int i = 0; i < 4; i++) submit(0, job_packet(PktSort, 0, job[i]), 1, index);
    for (int i = 0; i < 4; i++) expect_done(0, job[i], 0);
    drain();
  endtask

  // Each queue gets one filter filter_program that fails one check, queue 14 a good one
  task test_filter_malformed();
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    job_t   job     [15];
    int     index;
    int     pasid = 1;
    longint filter_program;
    setup_queues(15, 2, 1);
    load_table("filter_kinds", pasid, table_value, keys, num_keys);
    for (int q = 0; q < 15; q++) begin
      table_t shifted = table_value;
      int predicates = 1;
      filter_program = new_program(pasid);
      tb_filter_constants(pasid, filter_program + 64, table_value.column[0].base, 4, 2, KindUnsigned, 4, 1);
      write_predicate(pasid, filter_program, 0, 0, KindUnsigned, OpEq, 0, 0, 64);
      case (q)
        0: write_predicate(pasid, filter_program, 0, 0, KindUnsigned, 7, 0, 0, 64);
        1: write_predicate(pasid, filter_program, 0, 0, KindUnsigned, OpIn, 0, 0, 64);
        2: write_predicate(pasid, filter_program, 0, 0, KindUnsigned, OpIn, 0, 17, 64);
        3: write_predicate(pasid, filter_program, 0, 0, KindUnsigned, OpEq, 2, 0, 64);
        4: write_predicate(pasid, filter_program, 0, 6, KindUnsigned, OpEq, 0, 0, 64);
        5: write_predicate(pasid, filter_program, 0, 0, 5, OpEq, 0, 0, 64);
        6: write_predicate(pasid, filter_program, 0, 1, KindFloat32, OpEq, 0, 0, 64);
        8: write_predicate(pasid, filter_program, 0, 0, KindUnsigned, OpEq, 0, 0, 68);
        9: write_predicate(pasid, filter_program, 0, 0, KindUnsigned, OpEq, 0, 0, 56);
        10: begin
          write_predicate(pasid, filter_program, 0, 0, KindUnsigned, OpIn, 0, 2, 64);
          write_bytes(pasid, filter_program + 64, '{8'h00, 8'h00, 8'h00, 8'h09});
          write_bytes(pasid, filter_program + 72, '{8'h00, 8'h00, 8'h00, 8'h03});
        end
        11: predicates = 9;
        default: ;
      endcase
      if (q == 7) shifted.column[0].base += 2;
      prepare_sort(pasid, shifted, keys, num_keys, table_value.rows * 16, job[q]);
      attach_filter(pasid, job[q], q == 12 ? 0 : q == 13 ? filter_program + 8 : filter_program, predicates, 0);
      submit(q, job_packet(PktSort, 0, job[q]), 1, index);
    end
    for (int q = 0; q < 14; q++) expect_done(q, job[q], -CodeInvalidDescriptor);
    expect_done(14, job[14], 0);
    drain();
    collect_log();
    for (int q = 0; q < 14; q++) expect_log_entry(q, CodeInvalidDescriptor, 0, job[q].descriptor);
    if (log_entries.size() != 0) fail($sformatf("%0d unexpected error log entries", log_entries.size()));
  endtask
