  // =============================================================================
  // opw_tests.svh : Top-level tests, selected by +test=<name>
  // =============================================================================

  // =============================================================================
  // Shared steps
  // =============================================================================

  int queues_used = 0;

  // Queues get PASIDs 1, 2 and so on, or all share PASID 1
  task setup_queues(input int count, input int size_log2, input bit shared = 0);
    block_enable();
    for (int q = 0; q < count; q++) queue_setup(q, size_log2, shared ? 1 : q + 1);
    queues_used = count > queues_used ? count : queues_used;
  endtask

  task expect_value(input int pasid, input longint va, input longint expected);
    longint value;
    wait_signal(pasid, va, value);
    expect_equal($sformatf("signal at 0x%0h", va), value, expected);
  endtask

  task write_bytes(input int pasid, input longint va, input byte data[]);
    foreach (data[i]) tb_host_write(pasid, va + i, data[i], 1);
  endtask

  // Sort of a generated case on queue q, output region of out_records records
  task sort_case(input string name, input int q, input longint out_records,
                           input bit barrier, output job_t job, output int index);
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    int     pasid = ring_pasid[q];
    load_table(name, pasid, table_value, keys, num_keys);
    if (out_records < 0) out_records = table_value.rows;
    prepare_sort(pasid, table_value, keys, num_keys, out_records * (key_bytes(
                 table_value, keys, num_keys) + 8), job);
    submit(q, job_packet(PktSort, barrier, job), 1, index);
  endtask

  task expect_signal(input int q, input job_t job, input longint expected);
    longint      value;
    longint      guard = 0;
    logic [31:0] status;
    value = tb_host_read(ring_pasid[q], job.completion, 8);
    while (value == 1 && guard <= timeout_cycles) begin
      wait_cycles(16);
      guard += 16;
      value = tb_host_read(ring_pasid[q], job.completion, 8);

      // A packet left in the ring of a stopped queue never completes
      if (value == 1 && guard % 1024 == 0) begin
        reg_read(queue_reg(q, QwStatus), status);
        if (status[1:0] == QueueError && status[15:8] == 0) begin
          value = tb_host_read(ring_pasid[q], job.completion, 8);
          if (value == 1) break;
        end
      end
    end
    if (value == 1) fail($sformatf("completion at 0x%0h never written", job.completion));
    expect_equal($sformatf("signal of the job at 0x%0h", job.completion), value, expected);
  endtask

  task resume_job(input int q, input int origin, input job_t suspended,
                            input longint out_bytes, output job_t job, output int index);
    int pasid = ring_pasid[q];
    job = suspended;
    job.output_size = out_bytes;
    job.output_base = tb_alloc(pasid, out_bytes + 64);
    tb_host_fill(pasid, job.output_base, out_bytes, 8'h5A);
    new_completion(pasid, job.completion);
    if (pasid != ring_pasid[origin]) fail("a RESUME must run with the PASID of the suspended job");
    submit(q, job_packet(PktResume, 0, job), 1, index);
  endtask

  // Queue registers against the model once everything has drained
  task check_queue_registers();
    logic [31:0] value;
    for (int q = 0; q < queues_used; q++) begin
      reg_read(queue_reg(q, QwStatus), value);
      expect_equal($sformatf("queue %0d state", q), value[1:0], tb_model_queue(q, 0));
      expect_equal($sformatf("queue %0d error code", q), value[31:16], tb_model_queue(q, 1));
      expect_equal($sformatf("queue %0d jobs in flight", q), value[15:8], 0);
      reg_read(queue_reg(q, QwWrIndex), value);
      expect_equal($sformatf("queue %0d WR_INDEX", q), value, tb_model_queue(q, 2));
      reg_read(queue_reg(q, QwRdIndex), value);
      expect_equal($sformatf("queue %0d RD_INDEX", q), value, tb_model_queue(q, 3));
      reg_read(queue_reg(q, QwHeld), value);
      expect_equal($sformatf("queue %0d HELD", q), value, tb_model_queue(q, 4));
    end
  endtask

  // Packets that an ended queue never launched are dropped from the model
  task settle_error_queues();
    logic [31:0] status;
    logic [31:0] rd_index;
    for (int q = 0; q < queues_used; q++) begin
      if (tb_model_queue(q, 0) != QueueError) continue;
      reg_read(queue_reg(q, QwStatus), status);
      if (status[1:0] != QueueError || status[15:8] != 0) continue;
      reg_read(queue_reg(q, QwRdIndex), rd_index);
      void'(tb_unlaunched(q, rd_index));
    end
  endtask

  // A queue that the design has stopped while the model still runs it will
  // never drain, so it ends the wait after two polls instead of the watchdog
  function bit queue_stopped_early(input int q, input logic [31:0] status);
    return status[1:0] == QueueError && status[15:8] == 0 && tb_model_queue(q, 0) != QueueError;
  endfunction

  task drain();
    longint      guard = 0;
    int          stopped = 0;
    logic [31:0] status;
    while (tb_model_pending() != 0 || tb_outstanding() != 0) begin
      wait_cycles(256);
      guard += 256;
      settle_error_queues();
      for (int q = 0; q < queues_used; q++) begin
        reg_read(queue_reg(q, QwStatus), status);
        if (queue_stopped_early(q, status) && stopped++ > 0) begin
          fail($sformatf("queue %0d stopped with code %0d while the model runs it", q,
                         status[31:16]));
          guard = timeout_cycles + 1;
          break;
        end
      end
      if (guard > timeout_cycles) begin
        fail($sformatf("%0d packets still in flight", tb_model_pending()));
        break;
      end
    end
    wait_cycles(64);
    check_queue_registers();
  endtask

  // =============================================================================
  // Sort
  // =============================================================================

  task test_sort_case(input string name);
    job_t job;
    int   index;
    setup_queues(1, 4);
    sort_case(name, 0, -1, 0, job, index);
    expect_signal(0, job, 0);
    drain();
  endtask

  task test_sort_nullable();
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    job_t   job         [4];
    int     index;
    setup_queues(1, 4);
    load_table("sort_nullable", ring_pasid[0], table_value, keys, num_keys);
    for (int order = 0; order < 4; order++) begin
      keys[0].descending = order[0];
      keys[0].nulls_last = order[1];
      prepare_sort(ring_pasid[0], table_value, keys, num_keys, table_value.rows * 17, job[order]);
      submit(0, job_packet(PktSort, 0, job[order]), 1, index);
    end
    for (int order = 0; order < 4; order++) expect_signal(0, job[order], 0);
    drain();
  endtask

  task test_sort_long_nullable_key();
    job_t job[2];
    int index;
    setup_queues(1, 4);
    sort_case("sort_long_nullable_key", 0, -1, 0, job[0], index);
    sort_case("sort_four_nullable", 0, -1, 0, job[1], index);
    expect_signal(0, job[0], 0);
    expect_signal(0, job[1], 0);
    drain();
  endtask

  // Three regions: two fill, the last takes the rest
  task test_sort_suspend_resume();
    job_t first;
    job_t second;
    job_t third;
    int   index;
    setup_queues(2, 4);
    sort_case("sort_suspend", 0, 1000, 0, first, index);
    expect_signal(0, first, 2);
    resume_job(0, 0, first, 1000 * 16 + 8, second, index);
    expect_signal(0, second, 2);
    resume_job(0, 0, second, 3000 * 16, third, index);
    expect_signal(0, third, 0);
    drain();
  endtask

  // A barrier-bit packet waits for HELD to drop; the RESUME goes through queue 1
  task test_barrier_after_suspend();
    job_t suspended;
    job_t held_back;
    job_t resumed;
    int   index;
    setup_queues(2, 4, 1);
    sort_case("sort_suspend", 0, 500, 0, suspended, index);
    expect_signal(0, suspended, 2);
    sort_case("sort_random_small", 0, -1, 1, held_back, index);
    wait_cycles(3000);
    expect_equal("barrier-bit packet before the RESUME", tb_host_read(1, held_back.completion, 8), 1);
    resume_job(1, 0, suspended, 3000 * 16, resumed, index);
    expect_signal(1, resumed, 0);
    expect_signal(0, held_back, 0);
    drain();
  endtask

  // 32 Ki + 1 records: the second run holds one record
  task test_sort_multirun_fence();
    test_sort_case("sort_multirun_fence");
  endtask

  task test_sort_filter();
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    job_t   job;
    int     index;
    longint filter_program;
    int     pasid;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    load_table("sort_signed_desc", pasid, table_value, keys, num_keys);
    prepare_sort(pasid, table_value, keys, num_keys, table_value.rows * 15, job);

    // (c0 > 20 OR c1 IN {-5, 0, 100}) AND NOT c2 = 0, constants normalized
    filter_program = tb_alloc(pasid, 512);
    tb_host_fill(pasid, filter_program, 512, 0);
    write_bytes(pasid, filter_program + 0, '{8'd0, 8'd1, 8'd3, 8'h00, 8'd0, 8'd0, 8'd64, 8'd0});
    write_bytes(pasid, filter_program + 8, '{8'd1, 8'd1, 8'd6, 8'h00, 8'd3, 8'd0, 8'd72, 8'd0});
    write_bytes(pasid, filter_program + 16, '{8'd2, 8'd1, 8'd0, 8'h01, 8'd0, 8'd0, 8'd96, 8'd0});
    write_bytes(pasid, filter_program + 64, '{8'h80, 8'h00, 8'h00, 8'h14});
    write_bytes(pasid, filter_program + 72, '{8'h7F, 8'hFB});
    write_bytes(pasid, filter_program + 80, '{8'h80, 8'h00});
    write_bytes(pasid, filter_program + 88, '{8'h80, 8'h64});
    write_bytes(pasid, filter_program + 96, '{8'h80});
    tb_host_write(pasid, job.descriptor + 5, 3, 1);
    tb_host_write(pasid, job.descriptor + 6, 8'h01, 1);
    tb_host_write(pasid, job.descriptor + 24, filter_program, 8);
    submit(0, job_packet(PktSort, 0, job), 1, index);
    expect_signal(0, job, 0);
    drain();
  endtask

  // =============================================================================
  // Queue protocol
  // =============================================================================

  // Two producers claim slots 0 and 1 and ring in the opposite order
  task test_doorbell_out_of_order();
    table_t        table_value;
    key_t          keys[4];
    int            num_keys;
    job_t          job         [2];
    logic   [31:0] value;
    setup_queues(1, 4);
    load_table("sort_random_small", 1, table_value, keys, num_keys);
    for (int i = 0; i < 2; i++) begin
      prepare_sort(1, table_value, keys, num_keys, table_value.rows * 16, job[i]);
      tb_write_packet(0, 1, slot_va(0, i), i, job_packet(PktSort, 0, job[i]), 1);
    end
    next_index[0] = 2;
    ring_doorbell(0, 2);
    ring_doorbell(0, 1);
    reg_read(queue_reg(0, QwWrIndex), value);
    expect_equal("WR_INDEX after a stale doorbell", value, 2);
    expect_signal(0, job[0], 0);
    expect_signal(0, job[1], 0);
    ring_doorbell(0, 1);
    drain();
  endtask

  // The header lands long after the doorbell, so the first fetches see INVALID
  task test_invalid_header_backoff();
    table_t         table_value;
    key_t           keys[4];
    int             num_keys;
    job_t           job;
    bit     [511:0] packet;
    setup_queues(1, 4);
    reg_write(RegFetchBackoff, 40);
    load_table("sort_single_row", 1, table_value, keys, num_keys);
    prepare_sort(1, table_value, keys, num_keys, 16, job);
    packet = job_packet(PktSort, 0, job);
    tb_write_packet(0, 1, slot_va(0, 0), 0, packet, 0);
    next_index[0] = 1;
    ring_doorbell(0, 1);
    wait_cycles(2000);
    expect_equal("completion before the header was written", tb_host_read(1, job.completion, 8), 1);
    tb_write_header(0, 1, slot_va(0, 0), 0, int'(packet[15:0]));
    tb_model_step();
    expect_signal(0, job, 0);
    drain();
  endtask

  task test_barrier_and_or();
    job_t   job         [2];
    job_t   after;
    longint host_signal;
    longint barrier_and;
    longint barrier_or;
    int     index;
    setup_queues(2, 4, 1);
    new_completion(1, host_signal);
    new_completion(1, barrier_and);
    new_completion(1, barrier_or);
    sort_case("sort_random_small", 0, -1, 0, job[0], index);
    sort_case("sort_zipf_small", 0, -1, 0, job[1], index);

    // AND over both jobs and a null entry, then OR over a host signal and a job
    submit(1, barrier_packet(
           PktBarrierAnd, 0, job[0].completion, 0, job[1].completion, 0, 0, barrier_and), 1, index);
    submit(1, barrier_packet(PktBarrierOr, 0, host_signal, 0, 0, 0, job[0].completion, barrier_or), 1,
           index);
    sort_case("sort_all_equal", 1, -1, 1, after, index);
    expect_signal(1, after, 0);
    expect_equal("AND barrier", tb_host_read(1, barrier_and, 8), 0);
    expect_equal("OR barrier", tb_host_read(1, barrier_or, 8), 0);

    // OR waiting on the host alone
    submit(1, barrier_packet(PktBarrierOr, 0, host_signal, 0, 0, 0, 0, barrier_or), 1, index);
    wait_cycles(3000);
    tb_host_write(1, host_signal, 0, 8);
    tb_model_step();
    drain();
  endtask

  task test_queue_abort_with_barrier_waiting();
    job_t   big;
    longint barrier;
    int     index;
    setup_queues(2, 4, 1);
    new_completion(1, barrier);
    sort_case("sort_multirun_fence", 0, -1, 0, big, index);
    submit(1, barrier_packet(PktBarrierAnd, 0, big.completion, 0, 0, 0, 0, barrier), 1, index);
    wait_cycles(4000);
    expect_equal("job still running at the abort", tb_host_read(1, big.completion, 8), 1);
    tb_abort(0);
    reg_write(queue_reg(0, QwCtrl), 2);
    expect_signal(0, big, -6);
    expect_value(1, barrier, -8);
    drain();
  endtask

  task test_invalid_descriptor();
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    job_t   job         [4];
    int     index;
    setup_queues(4, 4);
    for (int q = 0; q < 4; q++) begin
      load_table("sort_random_small", ring_pasid[q], table_value, keys, num_keys);
      prepare_sort(ring_pasid[q], table_value, keys, num_keys, table_value.rows * 16, job[q]);
    end
    tb_host_write(ring_pasid[0], job[0].descriptor + 4, 0, 1);
    tb_host_write(ring_pasid[1], job[1].descriptor + 34, 4, 1);
    job[2].output_base += 8;
    tb_host_write(ring_pasid[3], job[3].descriptor + 0, PktJoin, 1);
    for (int q = 0; q < 4; q++) submit(q, job_packet(PktSort, 0, job[q]), 1, index);
    for (int q = 0; q < 4; q++) expect_signal(q, job[q], -2);
    drain();
  endtask

  task test_memory_error();
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    job_t   job         [2];
    int     index;
    setup_queues(2, 4);
    load_table("sort_random_small", 1, table_value, keys, num_keys);
    prepare_sort(1, table_value, keys, num_keys, table_value.rows * 16, job[0]);
    tb_error_range(1, table_value.column[0].base + 4096 * 4, 64);
    submit(0, job_packet(PktSort, 0, job[0]), 1, index);
    load_table("sort_random_small", 2, table_value, keys, num_keys);
    table_value.column[0].base = 64'h7F_0000_0000;
    prepare_sort(2, table_value, keys, num_keys, table_value.rows * 16, job[1]);
    submit(1, job_packet(PktSort, 0, job[1]), 1, index);
    expect_signal(0, job[0], -3);
    expect_signal(1, job[1], -3);
    drain();
  endtask

  // Head entry of the error log, then pop it
  task expect_log(input int q, input int code, input int index, input longint addr);
    logic [31:0] value;
    reg_read(RegErrlogCount, value);
    if (value[7:0] == 0) begin
      fail($sformatf("no error log entry for queue %0d code %0d", q, code));
      return;
    end
    reg_read(RegErrlogInfo, value);
    expect_equal("error log queue", value[5:0], q);
    expect_equal("error log code", value[31:16], code);
    reg_read(RegErrlogIndex, value);
    expect_equal("error log packet index", value, index);
    reg_read(RegErrlogInfo + 16'h8, value);
    expect_equal("error log address low", value, addr[31:0]);
    reg_read(RegErrlogInfo + 16'hC, value);
    expect_equal("error log address high", value, addr[63:32]);
    reg_write(RegErrlogPop, 0);
  endtask

  // A doorbell to a disabled queue is dropped, one past the ring fails the queue
  task test_bad_doorbell();
    logic [31:0] value;
    setup_queues(2, 2);
    reg_write(queue_reg(1, QwCtrl), 0);
    tb_queue_enable(1, 0);
    ring_doorbell(1, 1);

    // The log entry may land after the doorbell's B response
    wait_cycles(32);
    expect_log(1, StatusBadDoorbell, 1, 0);
    reg_read(queue_reg(1, QwStatus), value);
    expect_equal("disabled queue after a doorbell", value, 0);
    ring_doorbell(0, 5);
    wait_cycles(32);
    expect_log(0, StatusBadDoorbell, 5, 0);
    reg_read(queue_reg(0, QwStatus), value);
    expect_equal("queue state after an over-range doorbell", value[1:0], QueueError);
    expect_equal("queue error after an over-range doorbell", value[31:16], StatusBadDoorbell);
    queues_used = 1;
    drain();
  endtask

  // An unknown type stops the queue at that packet with no completion record
  task test_malformed_packet();
    job_t        job;
    int          index;
    longint      completion;
    bit   [511:0] packet;
    setup_queues(1, 4);
    sort_case("sort_single_row", 0, -1, 0, job, index);
    expect_signal(0, job, 0);
    new_completion(1, completion);
    packet = command_packet(PktSort, 0, job.descriptor, job.output_base, job.output_size,
                            job.continuation, completion);
    packet[7:0] = 8'd9;
    submit(0, packet, 1, index);
    wait_cycles(3000);
    expect_log(0, StatusMalformedPacket, 1, slot_va(0, 1));
    expect_equal("record of a malformed packet", tb_host_read(1, completion, 8), 1);
    drain();
  endtask

  // The merge pass fills the region, so the RESUME reruns the merge
  task test_sort_suspend_merge();
    job_t first;
    job_t resumed;
    int   index;
    setup_queues(1, 4);
    sort_case("sort_multirun_fence", 0, 20000, 0, first, index);
    expect_signal(0, first, 2);
    resume_job(0, 0, first, 32769 * 16, resumed, index);
    expect_signal(0, resumed, 0);
    drain();
  endtask

  // =============================================================================
  // Reset
  // =============================================================================

  task check_reset_values();
    logic [31:0] value;
    reg_read(RegId, value);
    expect_equal("ID", value, IdValue);
    reg_read(RegCtrl, value);
    expect_equal("CTRL", value, 0);
    reg_read(RegConfig, value);
    expect_equal("CONFIG", value, 32'h0080_1040);
    reg_read(RegFetchBackoff, value);
    expect_equal("FETCH_BACKOFF", value, 64);
    reg_read(RegSignalPoll, value);
    expect_equal("SIGNAL_POLL", value, 256);
    reg_read(RegErrlogCount, value);
    expect_equal("ERRLOG_COUNT", value, 0);
    for (int q = 0; q < MaxQueues; q += 21) begin
      for (int w = 0; w < 12; w++) begin
        reg_read(queue_reg(q, w), value);
        expect_equal($sformatf("queue %0d word %0d", q, w), value, 0);
      end
    end
  endtask

  task test_reset_idle();
    check_reset_values();
    setup_queues(1, 4);
    reset_block(10);
    tb_block_reset();
    queues_used = 0;
    wait_cycles(10);
    check_reset_values();
  endtask

  task test_reset_mid_traffic();
    job_t job[3];
    int index;
    setup_queues(2, 4);
    sort_case("sort_multirun_fence", 0, -1, 0, job[0], index);
    sort_case("sort_random_small", 1, -1, 0, job[1], index);
    wait_cycles(3000);
    reset_block(5);
    tb_block_reset();
    queues_used = 0;
    wait_cycles(20);
    check_reset_values();
    setup_queues(1, 4);
    sort_case("sort_zipf_small", 0, -1, 0, job[2], index);
    expect_signal(0, job[2], 0);
    drain();
  endtask

  // A read presented in the first vif.cycle after the release is held until accepted
  task test_access_first_cycle_after_reset();
    logic   [31:0] value;
    logic   [ 1:0] resp;
    longint        release_cycle;
    longint        accept_cycle;
    vif.rst_n = 1'b0;
    wait_cycles(5);
    tb_block_reset();
    @(posedge vif.clk);
    #1;
    vif.rst_n = 1'b1;
    release_cycle = vif.cycle;
    vif.s_axil_araddr = RegId;
    vif.s_axil_arvalid = 1'b1;
    vif.s_axil_rready = 1'b1;
    accept_cycle = -1;
    for (int i = 0; i < 20 && accept_cycle < 0; i++) begin
      #1;
      if (vif.s_axil_arready) accept_cycle = vif.cycle + 1;
      step();
    end
    vif.s_axil_arvalid = 1'b0;
    if (accept_cycle < 0) begin
      fail("read in the first vif.cycle after reset never accepted");
    end else begin
      $display("first access accepted %0d cycles after the release", accept_cycle - release_cycle);
      if (accept_cycle - release_cycle < 3 || accept_cycle - release_cycle > 8) begin
        fail("first access outside cycles 3 to 8 after the release");
      end
    end
    for (int i = 0; i < 20 && !vif.s_axil_rvalid; i++) step();
    #1;
    expect_equal("ID read in the first vif.cycle", vif.s_axil_rdata, IdValue);
    step();
    vif.s_axil_rready = 1'b0;
    axil_write(RegCtrl, 1, resp);
    reg_read(RegCtrl, value);
    expect_equal("CTRL after the first write", value, 1);
  endtask

  // =============================================================================
  // Dispatch
  // =============================================================================

  task measure_dispatch(input int q, input string label);
    job_t   job;
    int     index;
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    load_table("sort_single_row", ring_pasid[q], table_value, keys, num_keys);
    prepare_sort(ring_pasid[q], table_value, keys, num_keys, 16, job);
    vif.watch_addr  = slot_va(q, next_index[q]);
    vif.fetch_cycle = -1;
    submit(q, job_packet(PktSort, 0, job), 1, index);
    for (int i = 0; i < 200 && vif.fetch_cycle < 0; i++) step();
    if (vif.fetch_cycle < 0) begin
      fail($sformatf("%s: no fetch within 200 cycles", label));
    end else begin
      $display("DISPATCH %s: %0d cycles from doorbell handshake to fetch ARVALID (target 16)", label,
               vif.fetch_cycle - doorbell_cycle);
      if (vif.fetch_cycle - doorbell_cycle > 16) fail($sformatf("%s dispatch over 16 cycles", label));
    end
    expect_signal(q, job, 0);
  endtask

  task test_dispatch_idle();
    setup_queues(1, 4);
    measure_dispatch(0, "idle");
    drain();
  endtask

  task test_dispatch_under_load();
    job_t job[2];
    int index;
    setup_queues(3, 4);
    sort_case("sort_multirun_fence", 0, -1, 0, job[0], index);
    sort_case("sort_random_small", 1, -1, 0, job[1], index);
    wait_cycles(2000);
    measure_dispatch(2, "under load");
    drain();
  endtask

  // A barrier polls its signal on read ID 1 while queue 2 rings its doorbell
  task test_dispatch_barrier_polling();
    job_t   job;
    job_t   after;
    longint barrier;
    int     index;
    setup_queues(3, 4, 1);
    reg_write(RegSignalPoll, 16);
    new_completion(1, barrier);
    sort_case("sort_multirun_fence", 0, -1, 0, job, index);
    submit(1, barrier_packet(PktBarrierAnd, 0, job.completion, 0, 0, 0, 0, barrier), 1, index);
    sort_case("sort_all_equal", 1, -1, 1, after, index);
    wait_cycles(2000);
    measure_dispatch(2, "with a barrier polling");
    expect_signal(0, job, 0);
    expect_signal(1, after, 0);
    expect_equal("barrier after its job", tb_host_read(1, barrier, 8), 0);
    drain();
  endtask

  // =============================================================================
  // Performance
  // =============================================================================

  // Phases are timed from the traffic of each region: run generation from the
  // first input read to the last scratch write, the merge from the first scratch
  // read to the last output write.
  task perf_sort(input string name, input string label, input bit long_keys);
    table_t table_value;
    key_t   keys[4];
    int     num_keys;
    job_t   job;
    int     index;
    int     pasid;
    int     kb;
    longint rungen_cycles;
    longint merge_cycles;
    real    rungen_rate;
    real    merge_rate;
    real    port_share;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    load_table(name, pasid, table_value, keys, num_keys);
    kb = key_bytes(table_value, keys, num_keys);
    prepare_sort(pasid, table_value, keys, num_keys, table_value.rows * (kb + 8), job);
    tb_watch(0, pasid, table_value.column[keys[0].column].base,
             table_value.rows * table_value.column[keys[0].column].stride);
    tb_watch(1, pasid, job.scratch, sort_scratch(table_value.rows, kb));
    tb_watch(2, pasid, job.output_base, job.output_size);
    submit(0, job_packet(PktSort, 0, job), 1, index);
    expect_signal(0, job, 0);
    rungen_cycles = tb_watch_cycle(1, 1, 1) - tb_watch_cycle(0, 0, 0);
    merge_cycles  = tb_watch_cycle(2, 1, 1) - tb_watch_cycle(1, 0, 0);
    rungen_rate   = real'(table_value.rows) / real'(rungen_cycles);
    merge_rate    = real'(table_value.rows) / real'(merge_cycles);
    port_share    = real'(job.output_size) / 64.0 / real'(merge_cycles);
    $display("PERF %s: run generation %0d cycles, %0.2f records a cycle", label, rungen_cycles,
             rungen_rate);
    $display("PERF %s: merge %0d cycles, %0.2f records a cycle, %0.1f%% of the write port",
             label, merge_cycles, merge_rate, 100.0 * port_share);
    if (long_keys) begin
      if (port_share < 0.75) begin
        fail($sformatf("%s: merge at %0.1f%% of the write port, below 75%%", label,
                       100.0 * port_share));
      end
    end else begin
      if (rungen_rate < 3.4) begin
        fail($sformatf("%s: run generation %0.3f records a cycle, below 3.4", label, rungen_rate));
      end
      if (merge_rate < 3.4) begin
        fail($sformatf("%s: merge %0.3f records a cycle, below 3.4", label, merge_rate));
      end
    end
    drain();
  endtask

  // =============================================================================
  // Partition and join
  // =============================================================================

  task prepare_partition(input int q, input int bits, input int mode,
                                   input longint out_bytes, output job_t job);
    table_t table_value;
    table_t none = '{default: 0, column: '{default: '{default: 0}}};
    key_t   keys[4];
    int     num_keys;
    int     pasid = ring_pasid[q];
    load_table("partition_input", pasid, table_value, keys, num_keys);
    job.descriptor   = tb_alloc(pasid, 512);
    job.output_size  = out_bytes;
    job.output_base  = tb_alloc(pasid, out_bytes + 64);
    job.scratch      = 0;
    job.continuation = tb_alloc(pasid, 512);
    new_completion(pasid, job.completion);
    write_descriptor(pasid, job.descriptor, PktPartition, num_keys, keys, table_value, none, 0, 0, 0,
                     bits, mode);
  endtask

  task test_partition_modes();
    job_t job[3];
    int index;
    setup_queues(1, 4);
    prepare_partition(0, 4, 0, 6000 * 16 + 4096, job[0]);
    prepare_partition(0, 10, 1, 6000 * 16 + 1024 * 64 + 4096, job[1]);
    prepare_partition(0, 0, 0, 6000 * 16 + 64, job[2]);
    for (int i = 0; i < 3; i++) submit(0, job_packet(PktPartition, 0, job[i]), 1, index);
    for (int i = 0; i < 3; i++) expect_signal(0, job[i], 0);
    drain();
  endtask

  // The histogram total is checked before the scatter, which never suspends
  task test_partition_region_small();
    job_t first;
    job_t resumed;
    int   index;
    setup_queues(1, 4);
    prepare_partition(0, 6, 1, 50_000, first);
    submit(0, job_packet(PktPartition, 0, first), 1, index);
    expect_signal(0, first, 2);
    resume_job(0, 0, first, 6000 * 16 + 64 * 64 + 4096, resumed, index);
    expect_signal(0, resumed, 0);
    drain();
  endtask

  task prepare_join(input int q, input string build_name, input string probe_name,
                              input int join_type, input longint out_bytes, output job_t job);
    table_t build;
    table_t probe;
    key_t   keys[4];
    key_t   probe_keys[4];
    int     num_keys;
    int     probe_num_keys;
    int     pasid = ring_pasid[q];
    int     kb;
    int     slot;
    longint capacity;
    longint scratch_size;
    load_table(build_name, pasid, build, keys, num_keys);
    load_table(probe_name, pasid, probe, probe_keys, probe_num_keys);
    keys[0].probe_column = probe_keys[0].column;
    kb = keys[0].width + int'(build.column[keys[0].column].has_nulls ||
                              probe.column[probe_keys[0].column].has_nulls);
    slot = (((kb + 7) / 8 * 8 + 8) + 15) / 16 * 16;
    capacity = 2097152 * 5 / 8 / (20 + (kb <= 8 ? 0 : slot));
    scratch_size = build.rows <= capacity ? build.rows * slot :
        2 * (build.rows + probe.rows) * slot + build.rows * (slot < 24 ? 24 : slot);
    job.descriptor = tb_alloc(pasid, 512);
    job.output_size = out_bytes;
    job.output_base = tb_alloc(pasid, out_bytes + 64);
    job.scratch = tb_alloc(pasid, scratch_size);
    job.continuation = tb_alloc(pasid, 512);
    new_completion(pasid, job.completion);
    write_descriptor(pasid, job.descriptor, PktJoin, num_keys, keys, build, probe, job.scratch,
                     scratch_size, join_type, 0, 0);
  endtask

  task test_join_types();
    job_t job[5];
    int index;
    setup_queues(1, 4);
    for (int t = 0; t < 5; t++) begin
      prepare_join(0, "join_build", "join_probe", t, 1 << 20, job[t]);
      submit(0, job_packet(PktJoin, 0, job[t]), 1, index);
    end
    for (int t = 0; t < 5; t++) expect_signal(0, job[t], 0);
    drain();
  endtask

  // Only the build side has nulls, so both sides carry the null byte
  task test_join_nullable_key();
    job_t job[2];
    int   index;
    setup_queues(1, 4);
    prepare_join(0, "join_build", "join_probe", JoinInner, 1 << 20, job[0]);
    prepare_join(0, "join_build", "join_probe", JoinAnti, 1 << 20, job[1]);
    for (int i = 0; i < 2; i++) submit(0, job_packet(PktJoin, 0, job[i]), 1, index);
    for (int i = 0; i < 2; i++) expect_signal(0, job[i], 0);
    drain();
  endtask

  // 300 equal build keys fill a bucket and its chain
  task test_join_build_same_bucket();
    job_t job;
    int   index;
    setup_queues(1, 4);
    prepare_join(0, "join_build_equal", "sort_all_equal", 0, 1 << 24, job);
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    expect_signal(0, job, 0);
    drain();
  endtask

  task test_join_probe_suspend();
    job_t first;
    job_t second;
    job_t third;
    int   index;
    setup_queues(1, 4);
    prepare_join(0, "join_build", "join_probe", 1, 16 * 2000, first);
    submit(0, job_packet(PktJoin, 0, first), 1, index);
    expect_signal(0, first, 2);
    resume_job(0, 0, first, 16 * 2000, second, index);
    expect_signal(0, second, 2);
    resume_job(0, 0, second, 1 << 20, third, index);
    expect_signal(0, third, 0);
    drain();
  endtask

  task test_join_large_build();
    job_t job;
    int   index;
    setup_queues(1, 4);
    prepare_join(0, "join_build_large", "join_probe", 0, 1 << 20, job);
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    expect_signal(0, job, 0);
    drain();
  endtask

  // The scatter runs from the first read of its own input scan to the last
  // write of a partition. The histogram pass scans the same column first, so
  // the input watch is set again once that scan has read the whole column.
  task perf_partition(input int bits);
    table_t table_value;
    table_t none = '{default: 0, column: '{default: '{default: 0}}};
    key_t   keys[4];
    int     num_keys;
    job_t   job;
    int     index;
    int     pasid;
    longint column_bytes;
    longint header_bytes;
    longint guard = 0;
    longint cycles;
    real    rate;
    setup_queues(1, 4);
    pasid = ring_pasid[0];
    load_table("perf_partition", pasid, table_value, keys, num_keys);
    column_bytes     = table_value.rows * table_value.column[0].stride;
    header_bytes     = ((64'd16 << bits) + 63) / 64 * 64;
    job.descriptor   = tb_alloc(pasid, 512);
    job.output_size  = header_bytes + table_value.rows * 16 + (64'd64 << bits);
    job.output_base  = tb_alloc(pasid, job.output_size + 64);
    job.scratch      = 0;
    job.continuation = tb_alloc(pasid, 512);
    new_completion(pasid, job.completion);
    write_descriptor(pasid, job.descriptor, PktPartition, num_keys, keys, table_value, none, 0, 0,
                     0, bits, 1);
    tb_watch(0, pasid, table_value.column[0].base, column_bytes);
    tb_watch(2, pasid, job.output_base + header_bytes, job.output_size - header_bytes);
    submit(0, job_packet(PktPartition, 0, job), 1, index);

    while (tb_watch_beats(0, 0) < column_bytes / 64 && guard <= timeout_cycles) begin
      wait_cycles(1);
      guard++;
    end
    tb_watch(0, pasid, table_value.column[0].base, column_bytes);
    expect_signal(0, job, 0);

    cycles = tb_watch_cycle(2, 1, 1) - tb_watch_cycle(0, 0, 0);
    rate   = real'(table_value.rows) / real'(cycles);
    $display("PERF partition p=%0d: scatter %0d cycles for %0d records, %0.2f records a cycle",
             bits, cycles, table_value.rows, rate);
    if (rate < 3.6) begin
      fail($sformatf("partition p=%0d: scatter %0.3f records a cycle, below 3.6", bits, rate));
    end
    drain();
  endtask

  // The probe phase runs from the first read of the probe column to the last
  // output write, so probe reads issued early count against the rate.
  task perf_join(input string probe_name, input string label, input real target);
    job_t   job;
    int     index;
    longint start;
    longint probe_cycles;
    longint probe_base;
    longint probes;
    real    rate;
    setup_queues(1, 4);
    prepare_join(0, "perf_join_build", probe_name, 0, 64'd1 << 26, job);
    probe_base = tb_host_read(ring_pasid[0], job.descriptor + 320, 8);
    probes = tb_host_read(ring_pasid[0], job.descriptor + 256, 8);
    tb_watch(0, ring_pasid[0], probe_base, probes * 8);
    tb_watch(2, ring_pasid[0], job.output_base, job.output_size);
    start = vif.cycle;
    submit(0, job_packet(PktJoin, 0, job), 1, index);
    expect_signal(0, job, 0);
    probe_cycles = tb_watch_cycle(2, 1, 1) - tb_watch_cycle(0, 0, 0);
    rate = real'(probes) / real'(probe_cycles);
    $display("PERF %s: job %0d cycles, probe phase %0d cycles for %0d probes, %0.2f probes a cycle",
             label, vif.cycle - start, probe_cycles, probes, rate);
    if (rate < target) begin
      fail($sformatf("%s: probe phase %0.3f probes a cycle, below %0.1f", label, rate, target));
    end
    drain();
  endtask

  `include "opw_tests_engines.svh"
  `include "opw_tests_system.svh"
  `include "opw_tests_resume.svh"
  `include "opw_tests_errlog.svh"
  `include "opw_tests_corner.svh"
  `include "opw_tests_long_keys.svh"
  `include "opw_tests_filter.svh"
  `include "opw_tests_chain.svh"
  `include "opw_tests_chain_corner.svh"
  `include "opw_tests_queue_rules.svh"
  `include "opw_tests_launch_abort.svh"

  // =============================================================================
  // Dispatch by name
  // =============================================================================

  task run_test(input string name);
    case (name)
      "test_sort_single_row":                  test_sort_case("sort_single_row");
      "test_sort_empty":                       test_sort_case("sort_empty");
      "test_sort_all_equal":                   test_sort_case("sort_all_equal");
      "test_sort_random_small":                test_sort_case("sort_random_small");
      "test_sort_zipf_small":                  test_sort_case("sort_zipf_small");
      "test_sort_sorted_desc":                 test_sort_case("sort_sorted_small");
      "test_sort_multirun_fence":              test_sort_multirun_fence();
      "test_sort_multilevel":                  test_sort_case("sort_multilevel");
      "test_sort_signed_desc":                 test_sort_case("sort_signed_desc");
      "test_sort_float_special":               test_sort_case("sort_float_special");
      "test_sort_nullable":                    test_sort_nullable();
      "test_sort_long_nullable_key":           test_sort_long_nullable_key();
      "test_sort_suspend_resume":              test_sort_suspend_resume();
      "test_sort_filter":                      test_sort_filter();
      "test_bad_doorbell":                     test_bad_doorbell();
      "test_malformed_packet":                 test_malformed_packet();
      "test_sort_suspend_merge":               test_sort_suspend_merge();
      "test_doorbell_out_of_order":            test_doorbell_out_of_order();
      "test_barrier_after_suspend":            test_barrier_after_suspend();
      "test_barrier_and_or":                   test_barrier_and_or();
      "test_queue_abort_with_barrier_waiting": test_queue_abort_with_barrier_waiting();
      "test_invalid_header_backoff":           test_invalid_header_backoff();
      "test_invalid_descriptor":               test_invalid_descriptor();
      "test_memory_error":                     test_memory_error();
      "test_reset_idle":                       test_reset_idle();
      "test_reset_mid_traffic":                test_reset_mid_traffic();
      "test_access_first_cycle_after_reset":   test_access_first_cycle_after_reset();
      "test_dispatch_idle":                    test_dispatch_idle();
      "test_dispatch_under_load":              test_dispatch_under_load();
      "test_dispatch_barrier_polling":         test_dispatch_barrier_polling();
      "test_partition_modes":                  test_partition_modes();
      "test_partition_region_small":           test_partition_region_small();
      "test_join_types":                       test_join_types();
      "test_join_nullable_key":                test_join_nullable_key();
      "test_join_build_same_bucket":           test_join_build_same_bucket();
      "test_join_probe_suspend":               test_join_probe_suspend();
      "test_join_large_build":                 test_join_large_build();
      "test_join_duplicates":                  test_join_duplicates();
      "test_join_empty_sides":                 test_join_empty_sides();
      "test_join_single_rows":                 test_join_single_rows();
      "test_join_string_keys":                 test_join_string_keys();
      "test_join_float_zero":                  test_join_float_zero();
      "test_join_filter":                      test_join_filter();
      "test_join_chain_spill":                 test_join_chain_spill();
      "test_join_chain_error":                 test_join_chain_error();
      "test_join_abort_chain_barrier":         test_join_abort_chain_barrier();
      "test_join_dup_key_chain_area":          test_join_dup_key_chain_area();
      "test_partition_bits":                   test_partition_bits();
      "test_partition_one_bucket":             test_partition_one_bucket();
      "test_partition_empty":                  test_partition_empty();
      "test_partition_write_error":            test_partition_write_error();
      "test_partition_filter":                 test_partition_filter();
      "test_filter_kinds":                     test_filter_kinds();
      "test_filter_all_none_tree":             test_filter_all_none_tree();
      "test_filter_malformed":                 test_filter_malformed();
      "test_counters_irq":                     test_counters_irq();
      "test_errlog_addresses":                 test_errlog_addresses();
      "test_sort_write_error_fence":           test_sort_write_error_fence();
      "test_sort_resume_chain":                test_sort_resume_chain();
      "test_sort_resume_after_abort":          test_sort_resume_after_abort();
      "test_resume_bad_continuation":          test_resume_bad_continuation();
      "test_sort_resume_leaf_traffic":         test_sort_resume_leaf_traffic();
      "test_resume_leaf_past_end":             test_resume_leaf_past_end();
      "test_join_resume_chain":                test_join_resume_chain();
      "test_join_resume_partitions":           test_join_resume_partitions();
      "test_join_resume_after_abort":          test_join_resume_after_abort();
      "test_join_resume_bad_continuation":     test_join_resume_bad_continuation();
      "test_random_mix_1",
      "test_random_mix_2",
      "test_random_mix_3",
      "test_random_mix_7":                     test_random_mix();
      "test_mix_semi_join_nullable_suspend":   test_mix_semi_join_nullable_suspend();
      "test_mix_anti_join_nullable_key":       test_mix_anti_join_nullable_key();
      "test_mix_two_write_errors":             test_mix_two_write_errors();
      "test_errlog_job_and_record":            test_errlog_job_and_record();
      "test_errlog_program_burst":             test_errlog_program_burst();
      "test_sort_merge_resume_equal":          test_sort_merge_resume_equal();
      "test_sort_abort_barrier_bursts":        test_sort_abort_barrier_bursts();
      "test_join_float_special_orders":        test_join_float_special_orders();
      "test_partition_float_special_orders":   test_partition_float_special_orders();
      "test_partition_p10_empty_single":       test_partition_p10_empty_single();
      "test_join_filter_rejects_all":          test_join_filter_rejects_all();
      "test_join_filter_partitioned":          test_join_filter_partitioned();
      "test_sort_long_prefix":                 test_sort_long_prefix();
      "test_sort_long_equal":                  test_sort_long_equal();
      "test_sort_long_merge_resume":           test_sort_long_merge_resume();
      "test_join_long_prefix":                 test_join_long_prefix();
      "test_join_long_fingerprint_twins":      test_join_long_fingerprint_twins();
      "test_partition_long_prefix":            test_partition_long_prefix();
      "test_filter_unsigned_ops":              test_filter_int_ops(0);
      "test_filter_signed_ops":                test_filter_int_ops(4);
      "test_filter_float_string_ops":          test_filter_float_string_ops();
      "test_filter_in_lists":                  test_filter_in_lists();
      "test_filter_beat_edges":                test_filter_beat_edges();
      "test_filter_trees":                     test_filter_trees();
      "test_filter_commands":                  test_filter_commands();
      "test_join_chain_inner":                 test_join_chain_type(0);
      "test_join_chain_left":                  test_join_chain_type(1);
      "test_join_chain_right":                 test_join_chain_type(2);
      "test_join_chain_semi":                  test_join_chain_type(3);
      "test_join_chain_anti":                  test_join_chain_type(4);
      "test_join_chain_interleave":            test_join_chain_interleave(0);
      "test_join_chain_interleave_right":      test_join_chain_interleave(2);
      "test_join_chain_read_error":            test_join_chain_read_error();
      "test_join_equal_chain_u64":             test_join_equal_chain("equal_chain_build",
                                                                     "equal_chain_probe", 1);
      "test_join_equal_chain_long":            test_join_equal_chain("equal_chain_long_build",
                                                                     "equal_chain_long_probe", 0);
      "test_join_partition_one_key":           test_join_partition_one_key();
      // 4,096 build rows times 4 matching probes, and 60 unmatched probes of the left join
      "test_join_chain_suspend_inner":         test_join_chain_suspend("equal_chain_build",
                                                                       "equal_chain_probe",
                                                                       JoinInner, 16384);
      "test_join_chain_suspend_left":          test_join_chain_suspend("equal_chain_build",
                                                                       "equal_chain_probe",
                                                                       JoinLeft, 16444);
      "test_join_abort_at_build":              test_join_abort_point(0);
      "test_join_abort_at_chain_write":        test_join_abort_point(1);
      "test_join_abort_at_chain_walk":         test_join_abort_point(2);
      "test_queue_disable_meets_fetch":        test_queue_disable_meets_fetch();
      "test_queue_ro_word_writes":             test_queue_ro_word_writes();
      "test_partition_late_write_error":       test_partition_late_write_error();
      "test_partition_abort_after_reads":      test_partition_abort_after_reads();
      "test_held_resume_abort_retry":          test_held_resume_abort_retry();
      "test_held_join_bad_pass_kind":          test_held_join_bad_pass_kind();
      "test_held_resume_early_failure":        test_held_resume_early_failure();
      "test_barrier_abort_signal_in_flight":   test_barrier_abort_signal_in_flight();
      "test_sort_join_string_int_keys":        test_sort_join_string_int_keys();
      "test_abort_waiting_for_scheduler":      test_abort_waiting_for_scheduler();
      "test_abort_waiting_for_job_entry":      test_abort_waiting_for_job_entry();
      "test_job_error_stops_waiting_packet":   test_job_error_stops_waiting_packet();
      "test_bad_doorbell_stops_waiting_packet": test_bad_doorbell_stops_waiting_packet();
      "test_release_error_stops_waiting_packet": test_release_error_stops_waiting_packet();
      "perf_scan_rates":                       perf_scan_rates();
      "perf_sort_1m":                          perf_sort("perf_sort_1m", "sort 1 Mi records", 0);
      "perf_sort_long_keys":                   perf_sort("perf_sort_long_keys", "sort 64-byte keys", 1);
      "perf_merge_skewed":                     perf_sort("perf_merge_skewed", "merge sorted input", 0);
      "perf_join_probe":                       perf_join("perf_join_probe_uniform", "probe uniform", 2.5);
      "perf_partition_p1":                     perf_partition(1);
      "perf_partition_p10":                    perf_partition(10);
      "perf_join_probe_zipf":                  perf_join("perf_join_probe_zipf", "probe Zipf 1.0", 1.5);
      "perf_join_probe_long_prefix":           perf_join_long_prefix();
      default:                                 fail({"unknown test ", name});
    endcase
  endtask
