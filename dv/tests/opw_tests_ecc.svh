  // =============================================================================
  // opw_tests_ecc.svh : Scratchpad ECC counters, interrupt and job status
  // =============================================================================

  // =============================================================================
  // Fault injection control
  // =============================================================================

  // Flips of one or two bits, one on every n-th word written to a bank RAM
  task arm_flips(input int bits, input int count, input int every);
    vif.ecc_flip_bits  = bits;
    vif.ecc_flip_every = every;
    vif.ecc_flips_left = count;
  endtask

  task disarm_flips();
    vif.ecc_flips_left = 0;
  endtask

  task wait_flips_placed(input longint count);
    longint guard = 0;
    while (vif.ecc_flips_placed < count && guard < timeout_cycles) begin
      step();
      guard++;
    end
    if (vif.ecc_flips_placed < count)
      fail($sformatf("%0d of %0d flips placed", vif.ecc_flips_placed, count));
  endtask

  // irq_o follows IRQ_STATUS and IRQ_ENABLE a few cycles after a register write
  task expect_irq(input string what, input logic [31:0] enable, input bit expected);
    reg_write(RegIrqEnable, enable);
    wait_cycles(2);
    expect_equal($sformatf("irq_o %s", what), vif.irq, expected);
  endtask

  // =============================================================================
  // Corrected errors
  // =============================================================================

  // Single-bit flips in the run data of a two-run SORT, in its merge staging
  // and in a second SORT alongside it
  task test_ecc_corrected();
    job_t        job          [3];
    logic [31:0] value;
    longint      reads_at_clear;
    longint      release_cycle;
    longint      read_first;
    int          index;
    logic [15:0] cleared      [13] = '{
        RegIrqStatus,
        RegIrqEnable,
        RegErrlogCount,
        RegErrlogInfo,
        RegErrlogIndex,
        RegEccCorrected,
        RegEccUncorrectable,
        RegPerfDoorbells,
        RegPerfLaunched,
        RegPerfRetired,
        RegPerfRdBeats,
        RegPerfWrBeats,
        RegPerfCyclesHi
    };
    setup_queues(2, 4, 1);
    reg_write(RegIrqEnable, 32'h4);
    expect_register("ECC_CORRECTED before any flip", RegEccCorrected, 0);
    expect_register("IRQ_STATUS before any flip", RegIrqStatus, 0);

    arm_flips(1, 600, 11);
    sort_case("sort_multirun_fence", 0, -1, 0, job[0], index);
    sort_case("sort_zipf_small", 1, -1, 0, job[1], index);

    // The first corrected read must raise cause 2 while the jobs still run
    while (vif.ecc_single_reads == 0 && tb_host_read(1, job[0].completion, 8) == 1) step();
    wait_cycles(16);
    reg_read(RegIrqStatus, value);
    expect_equal("IRQ_STATUS.ECC_CORRECTED after the first corrected read", value[2], 1);
    expect_equal("irq_o after the first corrected read", vif.irq, 1);

    // A clear in mid-run. A read counted after the write's response must set
    // the cause again, one around the write may or may not.
    reg_write(RegIrqStatus, 32'h4);
    reads_at_clear = vif.ecc_single_reads;
    expect_signal(0, job[0], 0);
    expect_signal(1, job[1], 0);
    disarm_flips();
    wait_quiet();
    $display("ECC: %0d single-bit flips placed in %0d word writes, %0d reads of a flipped word",
             vif.ecc_flips_placed, vif.ecc_word_writes, vif.ecc_single_reads);
    if (vif.ecc_single_reads == 0) fail("no flipped word was read, so nothing was checked");
    expect_register("ECC_CORRECTED", RegEccCorrected, vif.ecc_single_reads);
    expect_register("ECC_UNCORRECTABLE after single-bit flips", RegEccUncorrectable, 0);
    reg_read(RegIrqStatus, value);
    if (vif.ecc_single_reads > reads_at_clear)
      expect_equal("IRQ_STATUS after corrections that followed the clear", value, 4);
    else
      $display("ECC: no corrected read after the mid-run clear, IRQ_STATUS 0x%0h", value);

    // Enable mask, W1C of another bit, then W1C of cause 2
    if (value[2]) begin
      expect_irq("with ECC_CORRECTED enabled", 32'h4, 1);
      expect_irq("with ECC_CORRECTED masked", 32'hB, 0);
      expect_irq("with ECC_CORRECTED enabled again", 32'hF, 1);
      reg_write(RegIrqStatus, 32'hB);
      expect_register("IRQ_STATUS after W1C of other bits", RegIrqStatus, 4);
      reg_write(RegIrqStatus, 32'h4);
      wait_cycles(2);
      expect_register("IRQ_STATUS after W1C of cause 2", RegIrqStatus, 0);
      expect_equal("irq_o after W1C of cause 2", vif.irq, 0);
    end

    // A performance counter clear leaves the ECC counters, a write clears one
    reg_write(RegPerfDoorbells, 0);
    expect_register("ECC_CORRECTED after a PERF clear", RegEccCorrected, vif.ecc_single_reads);
    reg_write(RegEccCorrected, 32'h5A5A_0001);
    expect_register("ECC_CORRECTED after a write", RegEccCorrected, 0);

    // A second SORT with a flip in every line it writes counts from zero again
    vif.ecc_single_reads = 0;
    arm_flips(1, 1000, 1);
    reg_write(RegIrqEnable, 32'h4);
    sort_case("sort_random_small", 0, -1, 0, job[2], index);
    expect_signal(0, job[2], 0);
    disarm_flips();
    wait_quiet();
    $display("ECC: %0d reads of a flipped word in the second SORT", vif.ecc_single_reads);
    if (vif.ecc_single_reads == 0) fail("no flipped word was read in the second SORT");
    expect_register("ECC_CORRECTED after the second SORT", RegEccCorrected, vif.ecc_single_reads);
    expect_register("IRQ_STATUS after the second SORT", RegIrqStatus, 4);
    expect_equal("irq_o after the second SORT", vif.irq, 1);
    drain();

    // A reset clears the log, the causes and every counter, all non-zero here
    reg_write(queue_reg(1, QwCtrl), 0);
    tb_queue_enable(1, 0);
    ring_doorbell(1, 1);
    wait_cycles(8);
    expect_register("ERRLOG_COUNT before the reset", RegErrlogCount, 1);
    expect_register("IRQ_STATUS before the reset", RegIrqStatus, 5);
    reset_block(5);
    release_cycle = vif.cycle;
    tb_block_reset();
    queues_used = 0;
    wait_cycles(20);
    expect_equal("irq_o after the reset", vif.irq, 0);
    foreach (cleared[i])
      expect_register($sformatf("register 0x%03h after the reset", cleared[i]), cleared[i], 0);
    read_first = vif.cycle;
    reg_read(RegPerfCyclesLo, value);
    if (value < read_first - release_cycle - 8 || value > vif.cycle - release_cycle)
      fail($sformatf("PERF_CYCLES_LO %0d, read %0d to %0d cycles after the reset", value,
                     read_first - release_cycle, vif.cycle - release_cycle));
  endtask

  // =============================================================================
  // Uncorrectable error
  // =============================================================================

  // A double-bit flip in the first line that a SORT writes to the scratchpad.
  // Queue 1 holds a barrier on a host signal so that nothing else writes the
  // scratchpad until the flip is placed; queue 2 then runs beside the failing job.
  task test_ecc_uncorrectable();
    job_t        target;
    job_t        follower;
    job_t        beside;
    job_t        waiting;
    longint      host_signal;
    longint      barrier;
    logic [31:0] value;
    int          index;
    setup_queues(3, 4, 1);
    reg_write(RegIrqEnable, 32'h8);
    new_completion(1, host_signal);
    new_completion(1, barrier);
    submit(1, barrier_packet(PktBarrierAnd, 0, host_signal, 0, 0, 0, 0, barrier), 1, index);
    sort_case("sort_zipf_small", 1, -1, 0, waiting, index);

    vif.ecc_fail_queue = 0;
    vif.ecc_fail_index = 0;
    arm_flips(2, 1, 1);
    sort_case("sort_random_small", 0, -1, 0, target, index);
    wait_flips_placed(1);
    sort_case("sort_zipf_small", 0, -1, 0, follower, index);
    sort_case("sort_sorted_small", 2, -1, 0, beside, index);

    expect_signal(0, target, -CodeEccError);
    expect_signal(2, beside, 0);
    if (vif.ecc_double_reads == 0) fail("the double-bit flip was never read");
    wait_cycles(16);

    // Counters, causes and the log entry of the failing job
    expect_register("ECC_UNCORRECTABLE", RegEccUncorrectable, vif.ecc_double_reads);
    expect_register("ECC_CORRECTED after a double-bit flip", RegEccCorrected, 0);
    expect_register("IRQ_STATUS after an uncorrectable error", RegIrqStatus, 32'h9);
    expect_equal("irq_o after an uncorrectable error", vif.irq, 1);
    expect_irq("with only ERRLOG enabled", 32'h1, 1);
    expect_irq("with ECC_UNCORRECTABLE and ERRLOG masked", 32'h6, 0);
    reg_write(RegIrqStatus, 32'h8);
    expect_register("IRQ_STATUS after W1C of cause 3", RegIrqStatus, 32'h1);
    reg_read(queue_reg(0, QwStatus), value);
    expect_equal("queue 0 state after the error", value[1:0], QueueError);
    expect_equal("queue 0 error code", value[31:16], CodeEccError);
    reg_read(queue_reg(1, QwStatus), value);
    expect_equal("queue 1 state", value[1:0], 1);
    reg_read(queue_reg(2, QwStatus), value);
    expect_equal("queue 2 state", value[1:0], 1);

    // A write to ECC_CORRECTED leaves ECC_UNCORRECTABLE
    reg_write(RegEccCorrected, 0);
    expect_register("ECC_UNCORRECTABLE after a write to ECC_CORRECTED", RegEccUncorrectable,
                    vif.ecc_double_reads);
    reg_write(RegEccUncorrectable, 32'hFFFF_FFFF);
    expect_register("ECC_UNCORRECTABLE after a write", RegEccUncorrectable, 0);

    // The waiting queue runs once released
    tb_host_write(1, host_signal, 0, 8);
    tb_model_step();
    expect_value(1, barrier, 0);
    expect_signal(1, waiting, 0);
    drain();
    collect_log();
    expect_log_entry(0, CodeEccError, 0, 0);
    if (log_entries.size() != 0) fail($sformatf("%0d unexpected error log entries", log_entries.size()));
    $display("ECC: double-bit flip read %0d times, follower signal %0d", vif.ecc_double_reads,
             tb_host_read(1, follower.completion, 8));
  endtask
