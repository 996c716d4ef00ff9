// =============================================================================
// opw_cmdq_tests.svh : Directed and random tests of opw_cmdq
// =============================================================================

class opw_cmdq_tests extends opw_cmdq_host;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  static task automatic expect_status(int queue, int state, status_e code);
    logic [31:0] status;
    qreg_read(queue, 7, status);
    check(status[1:0] == 2'(state) && status[31:16] == 16'(code), $sformatf(
          "queue %0d status 0x%08h, expected state %0d code %0d", queue, status, state, code));
  endtask

  static function automatic bit logged_code(int queue, status_e code);
    foreach (logged[n]) begin
      if (logged[n].queue_id == queue_id_t'(queue) && logged[n].code == code) return 1'b1;
    end
    return 1'b0;
  endfunction

  static function automatic bit aborted(int queue);
    foreach (abort_seen[n]) if (abort_seen[n] == queue) return 1'b1;
    return 1'b0;
  endfunction

  static function automatic beat_t barrier_beat(pkt_type_e kind, addr_t s0, addr_t s1, addr_t s2,
                                                addr_t completion);
    barrier_packet_t packet = '0;
    packet.header.kind = kind;
    packet.signal_addr[0] = s0;
    packet.signal_addr[1] = s1;
    packet.signal_addr[2] = s2;
    packet.completion_addr = completion;
    return beat_t'(packet);
  endfunction

  static task automatic set_signal(addr_t addr, logic [63:0] value);
    write_beat(addr, beat_t'(value), strb_t'(8'hFF));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  static task automatic test_launch_order_and_release();
    beat_t packets[8];
    logic [31:0] value;
    begin_test("launch_order_and_release");
    setup_queue(0, 2);
    for (int i = 0; i < 4; i++) begin
      packets[i] = command_beat(0, i, PktSort, 0);
      submit(0, i, packets[i]);
    end
    ring(0, 4);
    wait_launches(4);
    wait_idle();
    check(read_word32(read_addr(0)) == 4, "read index in memory after the first lap");
    for (int i = 4; i < 8; i++) begin
      packets[i] = command_beat(0, i, PktJoin, 0);
      submit(0, i, packets[i]);
    end
    ring(0, 8);
    wait_launches(8);
    wait_idle();
    for (int i = 0; i < 8; i++) check_launch(i, 0, i, packets[i]);
    for (int i = 0; i < 4; i++) begin
      check(read_word32(slot_addr(0, i)) [15:0] == 16'h0, $sformatf("slot %0d not released", i));
      check(read_beat(slot_addr(0, i)) == {packets[4+i][511:16], 16'h0}, "body overwritten");
    end
    check(read_word32(read_addr(0)) == 8, "read index in memory");
    qreg_read(0, 9, value);
    check(value == 8, "RD_INDEX");
    qreg_read(0, 10, value);
    check(value == 8, "FETCH_INDEX");
    end_test();
  endtask

  static task automatic test_dispatch_latency();
    int rung_at;
    int seen_at;
    begin_test("dispatch_latency");
    setup_queue(1, 4);
    submit(1, 0, command_beat(1, 0, PktSort, 0));
    tick(5);
    fork
      begin
        ring(1, 1);
        rung_at = cycle - 1;
      end
      begin
        seen_at = -1;
        while (seen_at < 0) begin
          @(posedge clk);
          if (fetch_req_valid) seen_at = cycle;
        end
      end
    join
    $display("  doorbell to fetch_req_valid_o: %0d cycles", seen_at - rung_at);
    check(seen_at - rung_at <= 6, $sformatf("dispatch took %0d cycles", seen_at - rung_at));
    wait_launches(1);
    end_test();
  endtask

  static task automatic test_invalid_backoff();
    beat_t packet;
    int fetches;
    begin_test("invalid_backoff");
    backoff = 100;
    setup_queue(0, 2);
    packet = command_beat(0, 0, PktSort, 0);
    write_body(0, 0, packet);
    ring(0, 1);
    tick(300);
    check(launched.size() == 0, "launched before the header was written");
    fetches = fetch_accept_cycle.size();
    check(fetches >= 2 && fetches <= 4, $sformatf("%0d fetches in 300 cycles", fetches));
    for (int n = 1; n < fetches; n++) begin
      check(fetch_accept_cycle[n] - fetch_accept_cycle[n-1] >= 100, "re-fetch before back-off");
    end
    write_header(0, 0, packet);
    wait_launches(1);
    check_launch(0, 0, 0, packet);
    end_test();
  endtask

  // Two doorbells of one queue in consecutive cycles, the later one stale
  static task automatic test_stale_doorbell_back_to_back();
    logic [31:0] value;
    begin_test("stale_doorbell_back_to_back");
    launch_hold = 1'b1;
    setup_queue(2, 3);
    submit(2, 0, command_beat(2, 0, PktSort, 0));
    submit(2, 1, command_beat(2, 1, PktSort, 0));
    ring(2, 2);
    ring(2, 1);
    tick(4);
    qreg_read(2, 8, value);
    check(value == 2, $sformatf("WR_INDEX %0d after a stale doorbell", value));
    launch_hold = 1'b0;
    wait_launches(2);
    wait_idle();
    check(logged.size() == 0, "stale doorbell logged");
    expect_status(2, 1, StatusOk);
    end_test();
  endtask

  static task automatic test_bad_doorbell();
    begin_test("bad_doorbell");
    setup_queue(3, 2);
    ring(3, 5);
    ring(6, 1);
    tick(20);
    expect_status(3, 2, StatusBadDoorbell);
    expect_status(6, 0, StatusOk);
    check(logged_code(3, StatusBadDoorbell), "over-range doorbell not logged");
    check(logged_code(6, StatusBadDoorbell), "doorbell to a disabled queue not logged");
    check(aborted(3) && !aborted(6), "abort_queue");
    end_test();
  endtask

  static task automatic test_malformed_and_fetch_error();
    beat_t bad;
    begin_test("malformed_and_fetch_error");
    setup_queue(0, 3);
    setup_queue(1, 3);
    submit(0, 0, command_beat(0, 0, PktSort, 0));
    bad = command_beat(0, 1, PktSort, 0);
    bad[7:0] = 8'd9;
    submit(0, 1, bad);
    submit(0, 2, command_beat(0, 2, PktSort, 0));
    submit(1, 0, command_beat(1, 0, PktSort, 0));
    error_beats[slot_addr(1, 0)>>6] = 1'b1;
    ring(0, 3);
    ring(1, 1);
    wait_launches(1);
    wait_idle();
    check(launched.size() == 1, $sformatf("%0d launches", launched.size()));
    expect_status(0, 2, StatusMalformedPacket);
    expect_status(1, 2, StatusMemoryError);
    check(logged_code(0, StatusMalformedPacket) && logged_code(1, StatusMemoryError), "log");
    foreach (logged[n]) begin
      if (logged[n].code == StatusMalformedPacket) begin
        check(logged[n].addr == slot_addr(0, 1) && logged[n].packet_index == 1, "malformed entry");
      end
    end
    check(read_word32(slot_addr(0, 2)) [7:0] == 8'd1, "packet after the malformed one released");
    end_test();
  endtask

  static task automatic test_barrier_bit();
    begin_test("barrier_bit");
    sched_auto_retire = 1'b0;
    setup_queue(0, 3);
    submit(0, 0, command_beat(0, 0, PktSort, 0));
    submit(0, 1, command_beat(0, 1, PktSort, 1));
    ring(0, 2);
    wait_launches(1);
    tick(100);
    check(launched.size() == 1, "barrier-bit packet launched with a job in flight");
    retire_queue.push_back('{queue_id: 0, origin_queue: 0, resume: 0, packet_index: 0, job: 0,
                           status: StatusOk, err_addr: '0, cmpl_error: 1'b0, cmpl_addr: '0});
    wait_launches(2);
    check_launch(1, 0, 1, command_beat(0, 1, PktSort, 1));
    end_test();
  endtask

  // Model counterexample: a RESUME retires before the suspended job it resumes
  static task automatic test_resume_retires_first();
    logic [31:0] held;
    begin_test("resume_retires_first");
    sched_auto_retire = 1'b0;
    setup_queue(0, 3);
    setup_queue(1, 3);
    submit(0, 0, command_beat(0, 0, PktSort, 0));
    submit(0, 1, command_beat(0, 1, PktSort, 1));
    submit(1, 0, command_beat(1, 0, PktResume, 0));
    ring(0, 2);
    wait_launches(1);
    ring(1, 1);
    wait_launches(2);
    retire_queue.push_back('{queue_id: 1, origin_queue: 0, resume: 1, packet_index: 0, job: 1,
                           status: StatusOk, err_addr: '0, cmpl_error: 1'b0, cmpl_addr: '0});
    tick(10);
    qreg_read(0, 11, held);
    check(held == 32'hFFFF_FFFF, $sformatf(
          "HELD %0d while the suspended retire is pending", $signed(held)));
    check(launched.size() == 2, "barrier-bit packet launched with a job in flight");
    retire_queue.push_back('{queue_id: 0, origin_queue: 0, resume: 0, packet_index: 0, job: 0,
                           status: StatusSuspended, err_addr: '0, cmpl_error: 1'b0, cmpl_addr: '0});
    wait_launches(3);
    qreg_read(0, 11, held);
    check(held == 0, "HELD after both retires");
    check_launch(2, 0, 1, command_beat(0, 1, PktSort, 1));
    end_test();
  endtask

  static task automatic test_held_blocks_barrier_bit();
    logic [31:0] held;
    begin_test("held_blocks_barrier_bit");
    sched_auto_retire = 1'b0;
    setup_queue(0, 3);
    setup_queue(1, 3);
    submit(0, 0, command_beat(0, 0, PktSort, 0));
    submit(0, 1, command_beat(0, 1, PktSort, 1));
    ring(0, 2);
    wait_launches(1);
    retire_queue.push_back('{queue_id: 0, origin_queue: 0, resume: 0, packet_index: 0, job: 0,
                           status: StatusSuspended, err_addr: '0, cmpl_error: 1'b0, cmpl_addr: '0});
    tick(100);
    qreg_read(0, 11, held);
    check(held == 1, "HELD after a suspension");
    check(launched.size() == 1, "barrier-bit packet passed a held packet");
    submit(1, 0, command_beat(1, 0, PktResume, 0));
    ring(1, 1);
    wait_launches(2);
    retire_queue.push_back('{queue_id: 1, origin_queue: 0, resume: 1, packet_index: 0, job: 1,
                           status: StatusOk, err_addr: '0, cmpl_error: 1'b0, cmpl_addr: '0});
    wait_launches(3);
    check_launch(2, 0, 1, command_beat(0, 1, PktSort, 1));
    end_test();
  endtask

  static task automatic check_record(addr_t addr, status_e status, int queue, int index);
    completion_t record = completion_t'(read_beat(addr));
    check(record.signal == expected_signal(status
          ) && record.status == status && record.queue_id == 16'(queue) &&
              record.packet_index == index_t'(index),
          $sformatf(
          "record at %0h: signal %0d status %0d queue %0d index %0d",
          addr,
          $signed(
              record.signal
          ),
          record.status,
          record.queue_id,
          record.packet_index
          ));
  endtask

  static task automatic test_barriers();
    addr_t s0 = addr_t'(SignalBase);
    addr_t s1 = addr_t'(SignalBase + 64);
    addr_t s2 = addr_t'(SignalBase + 128);
    addr_t r0 = addr_t'(RecordBase + 32'h1_0000);
    addr_t r1 = addr_t'(RecordBase + 32'h1_0040);
    addr_t r2 = addr_t'(RecordBase + 32'h1_0080);
    addr_t r3 = addr_t'(RecordBase + 32'h1_00C0);
    begin_test("barrier_and_or_fail");
    poll_interval = 20;
    setup_queue(2, 3);
    setup_queue(3, 3);
    setup_queue(4, 3);
    set_signal(s0, 1);
    set_signal(s1, 1);
    set_signal(s2, 1);
    submit(2, 0, barrier_beat(PktBarrierAnd, s0, 0, s1, r0));
    submit(2, 1, command_beat(2, 1, PktSort, 0));
    submit(3, 0, barrier_beat(PktBarrierOr, s1, s2, 0, r1));
    submit(4, 0, barrier_beat(PktBarrierAnd, 0, 0, 0, r2));
    ring(2, 2);
    ring(3, 1);
    ring(4, 1);
    tick(200);
    check(launched.size() == 0, "packet behind a waiting barrier launched");
    check_record(r2, StatusOk, 4, 0);
    set_signal(s0, 0);
    tick(200);
    check(read_beat(r0) == '0, "AND completed with one signal left");
    set_signal(s2, 0);
    tick(200);
    check_record(r1, StatusOk, 3, 0);
    check(read_beat(r0) == '0, "AND completed with one signal left");
    set_signal(s1, 0);
    wait_launches(1);
    check_record(r0, StatusOk, 2, 0);
    check_launch(0, 2, 1, command_beat(2, 1, PktSort, 0));

    // negative signal fails the barrier and the queue
    set_signal(s0, 64'hFFFF_FFFF_FFFF_FFF7);
    submit(4, 1, barrier_beat(PktBarrierAnd, s1, s0, 0, r3));
    ring(4, 2);
    tick(300);
    check_record(r3, StatusBarrierFailed, 4, 1);
    expect_status(4, 2, StatusBarrierFailed);
    check(logged_code(4, StatusBarrierFailed), "failed barrier not logged");
    wait_idle();
    end_test();
  endtask

  static function automatic addr_t completion_addr(int queue, int index);
    cmd_packet_t packet = cmd_packet_t'(command_beat(queue, index, PktSort, 0));
    return packet.completion_addr;
  endfunction

  static task automatic wait_read_index(int queue, int value, int limit = 2000);
    int start = cycle;
    while (read_word32(read_addr(queue)) != value && cycle - start < limit) @(posedge clk);
    check(read_word32(read_addr(queue)) == value, $sformatf(
          "queue %0d read index %0d, expected %0d", queue, read_word32(read_addr(queue)), value));
  endtask

  static task automatic wait_record(addr_t addr, int limit = 4000);
    int start = cycle;
    while (read_beat(addr) == '0 && cycle - start < limit) @(posedge clk);
  endtask

  static task automatic expect_jobs(int queue, int jobs);
    logic [31:0] status;
    qreg_read(queue, 7, status);
    check(status[15:8] == 8'(jobs), $sformatf(
          "queue %0d has %0d jobs in flight, expected %0d", queue, status[15:8], jobs));
  endtask

  // Queue 0 holds a command packet in the launch register while the barriers of
  // queues 1 and 2 launch. Queue 2 is then aborted under its own barrier, and
  // queue 0 is aborted while the barrier of queue 1 waits on its first job.
  static task automatic test_abort();
    addr_t job_signal = completion_addr(0, 0);
    addr_t other_signal = addr_t'(SignalBase);
    addr_t record1 = addr_t'(RecordBase + 32'h2_0000);
    addr_t record2 = addr_t'(RecordBase + 32'h2_0040);
    logic [31:0] value;
    bit found;
    begin_test("abort_with_barrier_waiting");
    launch_hold = 1'b1;
    sched_auto_retire = 1'b0;
    poll_interval = 30;
    setup_queue(0, 3);
    setup_queue(1, 3);
    setup_queue(2, 3);
    set_signal(job_signal, 1);
    set_signal(other_signal, 1);
    for (int i = 0; i < 3; i++) submit(0, i, command_beat(0, i, PktSort, 0));
    submit(1, 0, barrier_beat(PktBarrierAnd, job_signal, 0, 0, record1));
    submit(2, 0, barrier_beat(PktBarrierOr, other_signal, 0, 0, record2));
    ring(0, 3);
    ring(1, 1);
    ring(2, 1);

    // barriers launch past the held command packet
    wait_read_index(1, 1);
    wait_read_index(2, 1);
    check(launch_valid && launched.size() == 0,
          "command packet not waiting in the launch register");
    expect_jobs(1, 1);
    expect_jobs(2, 1);

    // abort under a waiting barrier of the same queue
    qreg_write(2, 6, 2);
    wait_record(record2);
    check_record(record2, StatusAborted, 2, 0);
    expect_status(2, 2, StatusAborted);

    // abort while another queue waits on a job of this queue
    launch_hold = 1'b0;
    wait_launches(1);
    launch_hold = 1'b1;
    tick(20);
    qreg_write(0, 6, 2);
    launch_hold = 1'b0;
    wait_record(record1);
    wait_idle();
    check_record(record1, StatusBarrierFailed, 1, 0);
    expect_status(1, 2, StatusBarrierFailed);
    found = 1'b0;
    foreach (logged[n]) begin
      if (logged[n].queue_id == 1 && logged[n].code == StatusBarrierFailed) begin
        found = 1'b1;
        check(logged[n].addr == job_signal && logged[n].packet_index == 0, "barrier log entry");
      end
    end
    check(found, "failed barrier not logged");
    expect_status(0, 2, StatusAborted);
    check(logged_code(0, StatusAborted) && logged_code(2, StatusAborted), "abort not logged");
    check(aborted(0) && aborted(1) && aborted(2), "abort_queue");
    for (int q = 0; q < 3; q++) expect_jobs(q, 0);

    // a packet in the launch register at the abort may still launch
    qreg_read(0, 9, value);
    check(value == launched.size(), "RD_INDEX after abort");
    for (int i = int'(value); i < 3; i++) begin
      check(read_word32(slot_addr(0, i)) [7:0] == 8'd1, "unlaunched packet left the ring");
    end
    end_test();
  endtask

  // Abort and restart while a fetch is still in flight
  static task automatic test_restart_during_fetch();
    logic [31:0] value;
    bit error;
    begin_test("restart_during_fetch");
    read_latency_min = 150;
    read_latency_max = 150;
    setup_queue(0, 2);
    submit(0, 0, command_beat(0, 0, PktSort, 0));
    ring(0, 1);
    tick(20);
    qreg_write(0, 6, 2);
    qreg_access(1, 0, 6, 0, value, error);
    check(!error, "disable refused with no job in flight");
    check(launched.size() == 0, "aborted fetch launched");
    expect_status(0, 0, StatusOk);
    read_latency_min = 2;
    read_latency_max = 6;
    qreg_write(0, 6, 1);
    ring(0, 1);
    wait_launches(1);
    wait_idle();
    check(launched.size() == 1, "packet launched twice");
    check_launch(0, 0, 0, command_beat(0, 0, PktSort, 0));
    end_test();
  endtask

  // A disable that waits for its queue's fetch holds back only that queue,
  // so another queue fetches its INVALID slot again on time meanwhile
  static task automatic test_backoff_beside_disable();
    beat_t packet;
    logic [31:0] value;
    bit error;
    int fetched_at[$];
    int disabled_at;
    begin_test("backoff_beside_disable");
    backoff = 20;
    read_latency_min = 150;
    read_latency_max = 150;
    setup_queue(0, 2);
    setup_queue(1, 2);
    packet = command_beat(1, 0, PktSort, 0);
    write_body(1, 0, packet);
    submit(0, 0, command_beat(0, 0, PktSort, 0));

    fork
      begin
        ring(1, 1);
        tick(100);
        ring(0, 1);
        tick(10);
        qreg_write(0, 6, 2);
        qreg_access(1, 0, 6, 0, value, error);
        check(!error, "disable of the aborted queue refused");
        disabled_at = cycle;
      end
      begin
        while (fetched_at.size() < 2) begin
          @(posedge clk);
          if (fetch_req_valid && fetch_req_ready && fetch_req.addr == slot_addr(1, 0)) begin
            fetched_at.push_back(cycle);
          end
        end
      end
    join
    check(fetched_at[1] < disabled_at, "disable finished before the re-fetch");

    // The response returns 150 cycles after the fetch, plus one for the handshake
    $display("  INVALID slot fetched again after %0d cycles beside a held disable",
             fetched_at[1] - fetched_at[0]);
    check(fetched_at[1] - fetched_at[0] <= 151 + 20 + 16, $sformatf(
          "re-fetch %0d cycles after the first fetch", fetched_at[1] - fetched_at[0]));

    write_header(1, 0, packet);
    wait_launches(1);
    wait_idle();
    check(launched.size() == 1, "aborted queue launched");
    check_launch(0, 1, 0, packet);
    end_test();
  endtask

  static task automatic test_register_rules();
    begin_test("register_rules");
    sched_auto_retire = 1'b0;
    qreg_write(5, 2, 17);
    qreg_write(5, 6, 1, 1);
    setup_queue(5, 2);
    qreg_write(5, 0, 32'h1000, 1);
    qreg_write(5, 12, 0, 1);
    submit(5, 0, command_beat(5, 0, PktSort, 0));
    ring(5, 1);
    wait_launches(1);
    qreg_write(5, 6, 0, 1);
    retire_queue.push_back('{queue_id: 5, origin_queue: 5, resume: 0, packet_index: 0, job: 0,
                           status: StatusOk, err_addr: '0, cmpl_error: 1'b0, cmpl_addr: '0});
    wait_idle();
    qreg_write(5, 6, 0);
    expect_status(5, 0, StatusOk);
    end_test();
  endtask

  // Random traffic: producers claim slots ahead of their doorbells
  static task automatic random_traffic(int seed, int queues, int packets, int stall);
    beat_t expected[int][int];
    int next_launch[int];
    int written;
    int submitted[int];
    begin_test($sformatf("random_traffic_seed%0d", seed));
    void'($urandom(seed));
    stall_percent = stall;
    for (int q = 0; q < queues; q++) begin
      setup_queue(q, 1 + q % 3);
      submitted[q]   = 0;
      next_launch[q] = 0;
    end
    written = 0;
    while (written < queues * packets) begin
      int q = $urandom_range(queues - 1);
      int free = (1 << ring_log2[q]) - (submitted[q] - int'(read_word32(read_addr(q))));
      if (submitted[q] < packets && free >= 2) begin
        int first = submitted[q];
        int count = (packets - first >= 2) ? 2 : 1;
        for (int i = first; i < first + count; i++) begin
          expected[q][i] =
              command_beat(q, i, pkt_type_e'($urandom_range(3, 1)), $urandom_range(3) == 0);
          write_body(q, i, expected[q][i]);
        end
        // second producer finishes first and rings first
        for (int i = first + count - 1; i >= first; i--) begin
          write_header(q, i, expected[q][i]);
          ring(q, i + 1);
        end
        submitted[q] += count;
        written += count;
      end else begin
        tick($urandom_range(20, 1));
      end
    end
    wait_launches(queues * packets, 40000);
    wait_idle(40000);
    foreach (launched[n]) begin
      int q = int'(launched[n].queue_id);
      int i = int'(launched[n].packet_index);
      check(i == next_launch[q], $sformatf(
            "queue %0d launched %0d, expected %0d", q, i, next_launch[q]));
      check(expected[q].exists(i) && launched[n].packet == cmd_packet_t'(expected[q][i]),
            "launched packet content");
      next_launch[q] = i + 1;
    end
    for (int q = 0; q < queues; q++) begin
      check(read_word32(read_addr(q)) == packets, $sformatf("queue %0d read index", q));
    end
    check(logged.size() == 0, "error logged in clean traffic");
    end_test();
  endtask

  // Random traffic with barrier packets among the commands. The barriers name
  // null signals or signals that read 0, so each completes on its first poll.
  static task automatic random_mixed(int seed, int queues, int packets, int stall);
    beat_t expected[int][int];
    bit    barrier[int][int];
    int    next_launch[int];
    int    submitted[int];
    int    written;
    int    collisions;
    addr_t zero_signal[2];
    begin_test($sformatf("random_mixed_seed%0d", seed));
    void'($urandom(seed));
    stall_percent  = stall;
    poll_interval  = 16;
    zero_signal[0] = addr_t'(SignalBase + 32'h1000);
    zero_signal[1] = addr_t'(SignalBase + 32'h1040);
    set_signal(zero_signal[0], 0);
    set_signal(zero_signal[1], 0);
    for (int q = 0; q < queues; q++) begin
      setup_queue(q, 1 + q % 3);
      submitted[q]   = 0;
      next_launch[q] = 0;
    end
    collisions = launch_collisions;

    written = 0;
    while (written < queues * packets) begin
      int q = $urandom_range(queues - 1);
      int free = (1 << ring_log2[q]) - (submitted[q] - int'(read_word32(read_addr(q))));
      if (submitted[q] < packets && free >= 1) begin
        int i = submitted[q];
        barrier[q][i] = $urandom_range(2) == 0;
        if (barrier[q][i]) begin
          expected[q][i] = barrier_beat(
              $urandom_range(
                  1
              ) ? PktBarrierAnd : PktBarrierOr,
              $urandom_range(
                  1
              ) ? zero_signal[0] : 0,
              $urandom_range(
                  1
              ) ? zero_signal[1] : 0,
              0,
              mixed_record(
                  q, i)
          );
        end else begin
          expected[q][i] =
              command_beat(q, i, pkt_type_e'($urandom_range(3, 1)), $urandom_range(3) == 0);
        end
        submit(q, i, expected[q][i]);
        ring(q, i + 1);
        submitted[q]++;
        written++;
      end else begin
        tick($urandom_range(8, 1));
      end
    end
    wait_idle(40000);

    // commands in order per queue, barriers complete with OK
    foreach (launched[n]) begin
      int q = int'(launched[n].queue_id);
      int i = int'(launched[n].packet_index);
      while (next_launch[q] < packets && barrier[q][next_launch[q]]) next_launch[q]++;
      check(i == next_launch[q], $sformatf(
            "queue %0d launched %0d, expected %0d", q, i, next_launch[q]));
      check(expected[q].exists(i) && launched[n].packet == cmd_packet_t'(expected[q][i]),
            "launched packet content");
      next_launch[q] = i + 1;
    end
    for (int q = 0; q < queues; q++) begin
      while (next_launch[q] < packets && barrier[q][next_launch[q]]) next_launch[q]++;
      check(next_launch[q] == packets, $sformatf("queue %0d stopped at %0d", q, next_launch[q]));
      for (int i = 0; i < packets; i++) begin
        if (barrier[q][i]) check_record(mixed_record(q, i), StatusOk, q, i);
      end
      check(read_word32(read_addr(q)) == packets, $sformatf("queue %0d read index", q));
    end
    check(logged.size() == 0, "error logged in clean traffic");
    $display("  barrier starts beside a waiting command packet: %0d", launch_collisions - collisions);
    end_test();
  endtask

  static function automatic addr_t mixed_record(int queue, int index);
    return addr_t'(RecordBase + 32'h3_0000 + (queue * 256 + index) * 64);
  endfunction

  static task automatic test_reset_mid_traffic();
    logic [31:0] value;
    bit error;
    begin_test("reset_mid_traffic");
    stall_percent = 20;
    setup_queue(0, 3);
    for (int i = 0; i < 6; i++) submit(0, i, command_beat(0, i, PktSort, 0));
    ring(0, 6);
    tick(25);
    rst_n <= 1'b0;
    tick(2);
    launched.delete();
    rst_n <= 1'b1;
    // request in the first cycle after the reset pipelines release
    tick(opw_pkg::RstPipeStages);
    qreg_access(0, 0, 8, 0, value, error);
    check(value == 0 && !error, "WR_INDEX after reset");
    expect_status(0, 0, StatusOk);
    tick(50);
    check(launched.size() == 0, "launch after reset of a disabled queue");
    check(!busy, "busy after reset");
    end_test();
  endtask

  // ===========================================================================
  // Job errors and log latency
  // ===========================================================================

  static function automatic int count_logged(int queue, status_e code);
    int count = 0;
    foreach (logged[n]) begin
      if (logged[n].queue_id == queue_id_t'(queue) && logged[n].code == code) count++;
    end
    return count;
  endfunction

  // Queues 0 to 3 each have their first job end with one of the job error
  // codes, all four retires back to back under err_event back-pressure, so
  // the retire port must stall. Queue 4 retires OK and SUSPENDED and stays
  // active.
  static task automatic test_job_error_stops_queue();
    status_e codes[4] = '{
        StatusInvalidDescriptor,
        StatusMemoryError,
        StatusScratchOverflow,
        StatusEccError
    };
    retire_t entry;
    bit found;
    begin_test("job_error_stops_queue");
    sched_auto_retire = 1'b0;
    for (int q = 0; q < 5; q++) begin
      setup_queue(q, 3);
      for (int i = 0; i < 2; i++) submit(q, i, command_beat(q, i, PktSort, 0));
      ring(q, 2);
    end
    wait_launches(10);

    // The log is held shut while the retires arrive, so the port stalls
    // whatever the random draws, and then opens at random.
    stall_percent = 100;
    for (int q = 0; q < 5; q++) begin
      entry              = '0;
      entry.queue_id     = queue_id_t'(q);
      entry.origin_queue = queue_id_t'(q);
      entry.packet_index = 0;
      entry.status       = q < 4 ? codes[q] : StatusOk;
      retire_queue.push_back(entry);
    end
    entry.packet_index = 1;
    entry.status       = StatusSuspended;
    retire_queue.push_back(entry);
    tick(12);
    stall_percent = 70;
    wait_idle();
    stall_percent = 0;

    for (int q = 0; q < 4; q++) begin
      expect_status(q, 2, codes[q]);
      check(aborted(q), $sformatf("queue %0d not aborted", q));
      check_record(completion_addr(q, 0), codes[q], q, 0);
      check_record(completion_addr(q, 1), StatusQueueError, q, 1);
      found = 1'b0;
      foreach (logged[n]) begin
        if (logged[n].queue_id == queue_id_t'(q) && logged[n].code == codes[q]) begin
          found = 1'b1;
          check(logged[n].packet_index == 0, $sformatf("queue %0d log packet index", q));
        end
      end
      check(found, $sformatf("queue %0d error code %0d not logged", q, codes[q]));
      check(count_logged(q, StatusQueueError) == 0, "job ended by the queue error was logged");
      expect_jobs(q, 0);
    end
    expect_status(4, 1, StatusOk);
    check(!aborted(4) && logged.size() == 4, "OK or SUSPENDED retire raised an error");
    check(retire_stalls > 0, "retire port never stalled");
    end_test();
  endtask

  // Doorbells to disabled queue 7, each just after another one so that the
  // round-robin pointer sits on the doorbell source, and a job error of queue
  // n retired n cycles after the doorbell so that its entry meets the
  // doorbell's entry at one of the offsets. An over-range doorbell to queue 6
  // ends the test. opw_csr shows an entry one cycle after its handshake,
  // which leaves 3 cycles here for the bound of the error log section.
  static task automatic test_doorbell_log_latency();
    int      rung_at;
    int      logged_at;
    int      start;
    retire_t entry;
    begin_test("doorbell_log_latency");
    sched_auto_retire = 1'b0;
    for (int q = 0; q < 6; q++) begin
      setup_queue(q, 2);
      submit(q, 0, command_beat(q, 0, PktSort, 0));
      ring(q, 1);
    end
    setup_queue(6, 2);
    wait_launches(6);

    for (int n = 0; n < 7; n++) begin
      ring(7, 2 * n + 1);
      tick(10);
      entry              = '0;
      entry.queue_id     = queue_id_t'(n);
      entry.origin_queue = queue_id_t'(n);
      entry.status       = StatusEccError;
      start              = logged.size();
      fork
        begin
          ring(n < 6 ? 7 : 6, 2 * n + 9);
          rung_at = cycle;
        end
        if (n < 6) begin
          @(posedge clk iff (doorbell_valid && doorbell_ready));
          tick(n);
          retire_queue.push_back(entry);
        end
      join
      while (cycle - rung_at < 40) @(posedge clk);
      logged_at = -1;
      for (int m = start; m < logged.size(); m++) begin
        if (logged[m].code == StatusBadDoorbell) logged_at = logged_cycle[m];
      end
      check(logged_at >= 0, $sformatf("doorbell %0d not logged", n));
      if (n < 6) check(count_logged(n, StatusEccError) == 1, "job error not logged");
      check(logged_at - rung_at <= 3, $sformatf(
            "doorbell %0d logged after %0d cycles", n, logged_at - rung_at));
    end
    expect_status(7, 0, StatusOk);
    expect_status(6, 2, StatusBadDoorbell);
    wait_idle();
    end_test();
  endtask

  // Each job error is retired with its own address, and the error log entry
  // must carry exactly that address. A SUSPENDED retire with an address set
  // must log nothing.
  static task automatic test_job_error_address();
    status_e codes[4] = '{
        StatusInvalidDescriptor,
        StatusMemoryError,
        StatusScratchOverflow,
        StatusEccError
    };
    addr_t addrs[4] = '{
        64'h0000_1234_5678_9AC0,
        64'hFEDC_BA98_7654_3200,
        64'h0000_0000_0040_0000,
        64'h8000_0000_0000_0040
    };
    retire_t entry;
    int found;
    begin_test("job_error_address");
    sched_auto_retire = 1'b0;
    for (int q = 0; q < 5; q++) begin
      setup_queue(q, 2);
      submit(q, 0, command_beat(q, 0, PktSort, 0));
      ring(q, 1);
    end
    wait_launches(5);

    for (int q = 0; q < 5; q++) begin
      entry              = '0;
      entry.queue_id     = queue_id_t'(q);
      entry.origin_queue = queue_id_t'(q);
      entry.status       = q < 4 ? codes[q] : StatusSuspended;
      entry.err_addr     = q < 4 ? addrs[q] : 64'hDEAD_BEEF_0000_0000;
      retire_queue.push_back(entry);
    end
    wait_idle();

    for (int q = 0; q < 4; q++) begin
      found = 0;
      foreach (logged[n]) begin
        if (logged[n].queue_id == queue_id_t'(q) && logged[n].code == codes[q]) begin
          found++;
          check(logged[n].addr == addrs[q], $sformatf(
                "queue %0d logged address %h, retired %h", q, logged[n].addr, addrs[q]));
        end
      end
      check(found == 1, $sformatf("queue %0d has %0d entries of code %0d", q, found, codes[q]));
    end
    check(count_logged(4, StatusSuspended) == 0 && logged.size() == 4,
          "SUSPENDED retire was logged");
    end_test();
  endtask

  // A job error with a failed record write gives two entries of the packet,
  // the job error first. Without a job error, the record error is logged
  // alone, SUSPENDED included. The log is held shut while the retires arrive.
  static task automatic test_record_error_entries();
    status_e codes[3] = '{StatusInvalidDescriptor, StatusOk, StatusSuspended};
    addr_t   job_addr = 64'h0000_0040_1234_5600;
    retire_t entry;
    int      first[3];
    int      count[3];
    begin_test("record_error_entries");
    sched_auto_retire = 1'b0;
    for (int q = 0; q < 3; q++) begin
      setup_queue(q, 2);
      submit(q, 0, command_beat(q, 0, PktSort, 0));
      ring(q, 1);
    end
    wait_launches(3);

    stall_percent = 100;
    for (int q = 0; q < 3; q++) begin
      entry              = '0;
      entry.queue_id     = queue_id_t'(q);
      entry.origin_queue = queue_id_t'(q);
      entry.status       = codes[q];
      entry.err_addr     = job_addr;
      entry.cmpl_error   = 1'b1;
      entry.cmpl_addr    = completion_addr(q, 0);
      retire_queue.push_back(entry);
    end
    tick(12);
    stall_percent = 60;
    wait_idle();
    stall_percent = 0;

    for (int q = 0; q < 3; q++) begin
      first[q] = -1;
      count[q] = 0;
      foreach (logged[n]) begin
        if (logged[n].queue_id != queue_id_t'(q)) continue;
        if (first[q] < 0) first[q] = n;
        count[q]++;
      end
    end
    check(count[0] == 2 && first[0] >= 0 && logged[first[0]].code == StatusInvalidDescriptor &&
          logged[first[0]].addr == job_addr, "job error not logged first");
    foreach (logged[n]) begin
      if (n > first[0] && logged[n].queue_id == 0) begin
        check(logged[n].code == StatusMemoryError && logged[n].addr == completion_addr(0, 0) &&
              logged[n].packet_index == 0, "record error of a failed job");
      end
    end
    for (int q = 1; q < 3; q++) begin
      check(count[q] == 1 && logged[first[q]].code == StatusMemoryError &&
            logged[first[q]].addr == completion_addr(q, 0),
            $sformatf("queue %0d record error entry", q));
    end
    expect_status(0, 2, StatusInvalidDescriptor);
    expect_status(1, 2, StatusMemoryError);
    expect_status(2, 2, StatusMemoryError);
    check(retire_stalls > 0, "retire port never stalled");
    end_test();
  endtask

  // ===========================================================================
  // Queue state changes that meet a fetch, a signal read or a retire
  // ===========================================================================

  // A disable of a queue with 2 slots and one SORT packet, started at a range
  // of delays after the doorbell, so that it meets the outstanding fetch, the
  // returned packet and its launch. An OKAY disable must leave the packet in
  // the ring unlaunched, and a disable after the launch must answer SLVERR.
  static task automatic test_disable_meets_fetch();
    beat_t packet;
    logic [31:0] value;
    bit error;
    int launched_count;
    int okay = 0;
    int refused = 0;
    begin_test("disable_meets_fetch");
    sched_auto_retire = 1'b0;
    read_latency_min = 12;
    read_latency_max = 12;
    setup_queue(0, 1);
    for (int i = 0; i < 12; i++) begin
      int delay = 2 * i;
      packet = command_beat(0, i, PktSort, 0);
      submit(0, i, packet);
      launched_count = launched.size();
      ring(0, i + 1);
      tick(delay);
      qreg_access(1, 0, 6, 0, value, error);
      tick(30);
      if (!error) begin
        okay++;
        check(launched.size() == launched_count, $sformatf(
              "delay %0d: packet launched on a queue disabled with OKAY", delay));
        if (launched.size() != launched_count) begin
          retire_queue.push_back('{queue_id: 0, origin_queue: 0, resume: 0, packet_index: i,
                                 job: 0, status: StatusOk, err_addr: '0, cmpl_error: 1'b0,
                                 cmpl_addr: '0});
          wait_idle();
          break;
        end
        expect_status(0, 0, StatusOk);
        expect_jobs(0, 0);
        check(read_word32(slot_addr(0, i)) [7:0] == 8'(PktSort), "discarded packet left the ring");
        qreg_read(0, 9, value);
        check(value == i, $sformatf("delay %0d: RD_INDEX %0d after the disable", delay, value));
        qreg_write(0, 6, 1);
        ring(0, i + 1);
        wait_launches(launched_count + 1);
      end else begin
        refused++;
        check(launched.size() == launched_count + 1, $sformatf(
              "delay %0d: disable refused with no job in flight", delay));
        expect_status(0, 1, StatusOk);
      end
      check_launch(launched_count, 0, i, packet);
      retire_queue.push_back('{queue_id: 0, origin_queue: 0, resume: 0, packet_index: i, job: 0,
                             status: StatusOk, err_addr: '0, cmpl_error: 1'b0, cmpl_addr: '0});
      wait_idle();
      check(launched.size() == launched_count + 1, "packet launched twice");
    end
    $display("  disables answered OKAY %0d, SLVERR %0d", okay, refused);
    check(okay > 0 && refused > 0, "delays did not reach both outcomes");
    end_test();
  endtask

  static task automatic wait_signal_read(addr_t addr);
    int start = cycle;
    while (!(signal_req_valid && signal_req_ready && signal_req.addr == addr)
           && cycle - start < 2000) begin
      @(posedge clk);
    end
    check(cycle - start < 2000, "no signal read issued");
  endtask

  // Each barrier is aborted while its signal read is in flight, after the
  // signal took the value that would end it. Both must end ABORTED. A barrier
  // whose outcome was taken before the abort keeps it.
  static task automatic test_abort_meets_signal_read();
    addr_t signal_and = addr_t'(SignalBase + 32'h400);
    addr_t signal_or = addr_t'(SignalBase + 32'h440);
    addr_t signal_ok = addr_t'(SignalBase + 32'h480);
    addr_t signal_fail = addr_t'(SignalBase + 32'h4C0);
    addr_t record_and = addr_t'(RecordBase + 32'h4_0000);
    addr_t record_or = addr_t'(RecordBase + 32'h4_0040);
    addr_t record_ok = addr_t'(RecordBase + 32'h4_0080);
    addr_t record_fail = addr_t'(RecordBase + 32'h4_00C0);
    begin_test("abort_meets_signal_read");
    poll_interval = 8;
    read_latency_min = 20;
    read_latency_max = 20;
    for (int q = 1; q < 5; q++) setup_queue(q, 3);

    // BARRIER_AND whose signal turns negative
    set_signal(signal_and, 1);
    submit(1, 0, barrier_beat(PktBarrierAnd, signal_and, 0, 0, record_and));
    ring(1, 1);
    wait_signal_read(signal_and);
    set_signal(signal_and, 64'hFFFF_FFFF_FFFF_FFFD);
    qreg_write(1, 6, 2);
    wait_record(record_and);
    wait_idle();
    check_record(record_and, StatusAborted, 1, 0);
    expect_status(1, 2, StatusAborted);
    check(count_logged(1, StatusBarrierFailed) == 0, "BARRIER_FAILED logged after the abort");
    check(count_logged(1, StatusAborted) == 1, "abort not logged once");

    // BARRIER_OR whose signal turns 0
    set_signal(signal_or, 1);
    submit(2, 0, barrier_beat(PktBarrierOr, signal_or, 0, 0, record_or));
    ring(2, 1);
    wait_signal_read(signal_or);
    set_signal(signal_or, 0);
    qreg_write(2, 6, 2);
    wait_record(record_or);
    wait_idle();
    check_record(record_or, StatusAborted, 2, 0);
    expect_status(2, 2, StatusAborted);

    // outcome OK taken before the abort
    set_signal(signal_ok, 1);
    submit(3, 0, barrier_beat(PktBarrierOr, signal_ok, 0, 0, record_ok));
    ring(3, 1);
    wait_signal_read(signal_ok);
    set_signal(signal_ok, 0);
    while (!(signal_rsp_valid && signal_rsp_ready)) @(posedge clk);
    qreg_write(3, 6, 2);
    wait_record(record_ok);
    wait_idle();
    check_record(record_ok, StatusOk, 3, 0);
    expect_status(3, 2, StatusAborted);

    // BARRIER_FAILED taken before the abort
    set_signal(signal_fail, 64'hFFFF_FFFF_FFFF_FFFB);
    submit(4, 0, barrier_beat(PktBarrierAnd, signal_fail, 0, 0, record_fail));
    ring(4, 1);
    wait_signal_read(signal_fail);
    while (!aborted(4)) @(posedge clk);
    qreg_write(4, 6, 2);
    wait_record(record_fail);
    wait_idle();
    check_record(record_fail, StatusBarrierFailed, 4, 0);
    expect_status(4, 2, StatusBarrierFailed);
    check(count_logged(4, StatusBarrierFailed) == 1 && count_logged(4, StatusAborted) == 0,
          "log of a barrier failed before the abort");

    // The abort of queue 5 starts at every offset from the signal read, so
    // that the read returns before, beside and after the abort. The record,
    // the queue code, the log and the abort note must name one outcome.
    read_latency_min = 6;
    read_latency_max = 6;
    setup_queue(5, 3);
    for (int i = 0; i < 12; i++) begin
      addr_t signal = addr_t'(SignalBase + 32'h500);
      addr_t record = addr_t'(RecordBase + 32'h4_0100 + i * 64);
      logic [31:0] status;
      completion_t ended;
      status_e outcome;
      int logs_failed = count_logged(5, StatusBarrierFailed);
      int logs_aborted = count_logged(5, StatusAborted);
      abort_cause[5] = StatusOk;
      set_signal(signal, 1);
      submit(5, i, barrier_beat(PktBarrierAnd, signal, 0, 0, record));
      ring(5, i + 1);
      wait_signal_read(signal);
      set_signal(signal, 64'hFFFF_FFFF_FFFF_FFFD);
      tick(i);
      qreg_write(5, 6, 2);
      wait_record(record);
      wait_idle();
      ended   = completion_t'(read_beat(record));
      outcome = ended.status;
      check(outcome inside {StatusAborted, StatusBarrierFailed}, $sformatf(
            "offset %0d: barrier ended with %0d", i, outcome));
      check_record(record, outcome, 5, i);
      expect_status(5, 2, outcome);
      check(count_logged(5, StatusBarrierFailed) - logs_failed == (outcome == StatusBarrierFailed)
            && count_logged(5, StatusAborted) - logs_aborted == (outcome == StatusAborted),
            $sformatf("offset %0d: log entries of a barrier ended with %0d", i, outcome));
      check(abort_cause[5] == (outcome == StatusAborted ? StatusAborted : StatusQueueError),
            $sformatf("offset %0d: abort note %0d", i, abort_cause[5]));
      qreg_write(5, 6, 0);
      qreg_read(5, 9, status);
      check(status == i + 1, "barrier not released");
      qreg_write(5, 6, 1);
    end
    end_test();
  endtask

  // Writes to the RO words answer OKAY and change nothing, in the active and
  // the disabled state. The reserved words answer SLVERR.
  static task automatic test_read_only_words();
    int words[4] = '{7, 8, 10, 11};
    logic [31:0] saved[4];
    logic [31:0] value;
    bit error;
    begin_test("read_only_words");
    sched_auto_retire = 1'b0;
    setup_queue(5, 2);
    submit(5, 0, command_beat(5, 0, PktSort, 0));
    submit(5, 1, command_beat(5, 1, PktSort, 0));
    ring(5, 2);
    wait_launches(2);
    retire_queue.push_back('{queue_id: 5, origin_queue: 5, resume: 0, packet_index: 0, job: 0,
                           status: StatusSuspended, err_addr: '0, cmpl_error: 1'b0,
                           cmpl_addr: '0});
    tick(40);

    for (int pass = 0; pass < 2; pass++) begin
      for (int n = 0; n < 4; n++) qreg_read(5, words[n], saved[n]);
      check(pass == 1 || (saved[0][15:8] == 1 && saved[1] == 2 && saved[2] == 2 &&
                          saved[3] == 1), "queue words before the writes");
      for (int n = 0; n < 4; n++) begin
        qreg_access(1, 5, words[n], 32'h1234, value, error);
        check(!error, $sformatf("pass %0d: write to RO word %0d answered SLVERR", pass, words[n]));
      end
      for (int n = 0; n < 4; n++) begin
        qreg_read(5, words[n], value);
        check(value == saved[n], $sformatf(
              "pass %0d: word %0d reads 0x%08h after a write, was 0x%08h",
              pass, words[n], value, saved[n]));
      end
      for (int w = 12; w < 16; w++) begin
        qreg_access(1, 5, w, 32'h1234, value, error);
        check(error, $sformatf("write to reserved word %0d answered OKAY", w));
        qreg_access(0, 5, w, 0, value, error);
        check(error && value == 0, $sformatf("read of reserved word %0d", w));
      end

      // disabled queue in the second pass
      if (pass == 0) begin
        retire_queue.push_back('{queue_id: 5, origin_queue: 5, resume: 0, packet_index: 1, job: 0,
                               status: StatusOk, err_addr: '0, cmpl_error: 1'b0, cmpl_addr: '0});
        wait_idle();
        qreg_write(5, 6, 0);
        expect_status(5, 0, StatusOk);
      end
    end
    end_test();
  endtask

  static task automatic expect_held(int queue, int held);
    logic [31:0] value;
    qreg_read(queue, 11, value);
    check($signed(value) == held, $sformatf(
          "queue %0d HELD %0d, expected %0d", queue, $signed(value), held));
  endtask

  static task automatic retire_resume(int queue, int origin, status_e status);
    retire_queue.push_back('{queue_id: queue_id_t'(queue), origin_queue: queue_id_t'(origin),
                           resume: 1, packet_index: 0, job: 1, status: status, err_addr: '0,
                           cmpl_error: 1'b0, cmpl_addr: '0});
  endtask

  // A SORT of queue 0 suspends, with a barrier-bit packet behind it. RESUME
  // packets on queues 1 to 3 end ABORTED, INVALID_DESCRIPTOR and SUSPENDED
  // and leave every HELD count alone. The RESUME on queue 4 completes OK,
  // which returns HELD of queue 0 to 0 and lets the barrier-bit packet go.
  static task automatic test_held_ok_resume_only();
    status_e ends[3] = '{StatusAborted, StatusInvalidDescriptor, StatusSuspended};
    begin_test("held_ok_resume_only");
    sched_auto_retire = 1'b0;
    for (int q = 0; q < 5; q++) setup_queue(q, 3);
    submit(0, 0, command_beat(0, 0, PktSort, 0));
    submit(0, 1, command_beat(0, 1, PktSort, 1));
    ring(0, 2);
    wait_launches(1);
    retire_queue.push_back('{queue_id: 0, origin_queue: 0, resume: 0, packet_index: 0, job: 0,
                           status: StatusSuspended, err_addr: '0, cmpl_error: 1'b0,
                           cmpl_addr: '0});
    tick(20);
    expect_held(0, 1);

    for (int q = 1; q < 4; q++) begin
      submit(q, 0, command_beat(q, 0, PktResume, 0));
      ring(q, 1);
      wait_launches(q + 1);
      if (ends[q-1] == StatusAborted) qreg_write(q, 6, 2);
      retire_resume(q, 0, ends[q-1]);
      tick(40);
      expect_held(0, 1);
      expect_held(q, 0);
      check(launched.size() == q + 1, $sformatf(
            "barrier-bit packet launched after a RESUME that ended with %0d", ends[q-1]));
      if (launched.size() != q + 1) break;
    end

    if (errors != 0) begin
      end_test();
      return;
    end
    submit(4, 0, command_beat(4, 0, PktResume, 0));
    ring(4, 1);
    wait_launches(5);
    retire_resume(4, 0, StatusOk);
    wait_launches(6);
    expect_held(0, 0);
    expect_held(4, 0);
    check_launch(5, 0, 1, command_beat(0, 1, PktSort, 1));
    end_test();
  endtask

  // ===========================================================================
  // Packet in the launch register when its queue leaves the active state
  // ===========================================================================

  // A packet offered to opw_sched and not taken in the cycle t in which its
  // queue leaves the active state must be withdrawn from t + 1 without a
  // transfer. One taken in cycle t has launched.
  static int watch_queue;
  static int watch_index;
  static bit watch_on;
  static int left_active;
  static int last_offered;
  static int offer_rises;
  static int taken_at;
  static int taken_count;
  static int note_at;
  static int launch_reports;
  static int retire_error_at;
  static int write_error_at;
  static int first_report_at;

  static task automatic watch_launch(int queue, int index);
    bit offered;
    bit was_offered = 1'b0;
    bit fell = 1'b0;
    watch_queue     = queue;
    watch_index     = index;
    watch_on        = 1'b1;
    left_active     = -1;
    last_offered    = -1;
    offer_rises     = 0;
    taken_at        = -1;
    taken_count     = 0;
    note_at         = -1;
    launch_reports  = 0;
    retire_error_at = -1;
    write_error_at  = -1;
    first_report_at = -1;
    while (watch_on) begin
      @(negedge clk);
      offered = launch_valid && launch.queue_id == queue_id_t'(queue)
              && launch.packet_index == index_t'(index);
      if (left_active < 0 && queue_state[queue] != QueueActive) left_active = cycle;
      if (offered) begin
        last_offered = cycle;
        if (fell) offer_rises++;
        if (launch_ready) begin
          taken_count++;
          taken_at = cycle;
        end
      end else if (was_offered && left_active >= 0) begin
        fell = 1'b1;
      end
      was_offered = offered;
      if (note_at < 0 && abort_valid && abort_ready && abort_queue == queue_id_t'(queue)) begin
        note_at = cycle;
      end
      if (perf.launched) begin
        launch_reports++;
        if (first_report_at < 0) first_report_at = cycle;
      end
      if (retire_error_at < 0 && retire_valid && retire_ready
          && retire.queue_id == queue_id_t'(queue) && retire.status != StatusOk) begin
        retire_error_at = cycle;
      end
      if (write_error_at < 0 && wr_rsp_valid && wr_rsp_ready && wr_rsp.error) begin
        write_error_at = cycle;
      end
    end
  endtask

  static task automatic wait_offered(int queue, int index, int limit = 2000);
    int start = cycle;
    do @(negedge clk);
    while (!(launch_valid && launch.queue_id == queue_id_t'(queue)
             && launch.packet_index == index_t'(index)) && cycle - start < limit);
    check(launch_valid && launch.queue_id == queue_id_t'(queue)
          && launch.packet_index == index_t'(index), $sformatf(
          "queue %0d packet %0d not waiting in the launch register", queue, index));
    @(posedge clk);
  endtask

  // A register write that gives up after limit cycles, because a disable that
  // is never answered would otherwise hang the test
  static task automatic qreg_write_bounded(int queue, int word, logic [31:0] wdata, int limit,
                                           output bit answered, output bit error,
                                           output int answered_at);
    int start = cycle;
    answered = 1'b0;
    error = 1'b0;
    answered_at = -1;
    if (word == 6 && wdata[1]) software_abort[queue] = 1'b1;
    qreg_req_valid <= 1'b1;
    qreg_req.write <= 1'b1;
    qreg_req.queue_id <= queue_id_t'(queue);
    qreg_req.word <= 4'(word);
    qreg_req.wdata <= wdata;
    do @(negedge clk); while (!qreg_req_ready && cycle - start < limit);
    if (!qreg_req_ready) begin
      @(posedge clk);
      qreg_req_valid <= 1'b0;
      return;
    end
    @(posedge clk);
    qreg_req_valid <= 1'b0;
    do @(negedge clk); while (!qreg_rsp_valid && cycle - start < limit);
    answered = qreg_rsp_valid;
    error = qreg_rsp.error;
    answered_at = cycle;
    @(posedge clk);
  endtask

  static function automatic int releases_of(int queue, int index);
    int slot = int'(slot_addr(queue, index) >> 6);
    if (!header_releases.exists(queue) || !header_releases[queue].exists(slot)) return 0;
    return header_releases[queue][slot];
  endfunction

  static function automatic int launches_of(int queue, int index);
    int count = 0;
    foreach (launched[n]) begin
      if (launched[n].queue_id == queue_id_t'(queue) && launched[n].packet_index == index) count++;
    end
    return count;
  endfunction

  // Outcome of a packet that was not taken before its queue left the active
  // state. The queue state is sampled one cycle after the state change, so
  // left_active is t + 1, and the packet may be offered in t + 1 at the most.
  static task automatic check_withdrawn(string cause, bit count_reports = 1'b1);
    check(left_active >= 0, $sformatf("%s: queue %0d stayed active", cause, watch_queue));
    check(taken_count == 0, $sformatf(
          "%s: queue %0d packet %0d taken in cycle %0d, queue left the active state in cycle %0d",
          cause, watch_queue, watch_index, taken_at, left_active - 1));
    check(last_offered <= left_active, $sformatf(
          {"%s: launch_valid_o still offers queue %0d packet %0d in cycle %0d, ",
           "%0d cycles after the queue left the active state in cycle %0d"},
          cause, watch_queue, watch_index, last_offered, last_offered - left_active + 1,
          left_active - 1));
    check(offer_rises == 0, $sformatf("%s: packet offered again after it was withdrawn", cause));
    check(note_at >= 0, $sformatf("%s: no abort note for queue %0d", cause, watch_queue));
    if (count_reports) begin
      check(launch_reports == 0, $sformatf("%s: %0d launch events", cause, launch_reports));
    end
  endtask

  // Disable once no job is in flight, and expect OKAY
  static task automatic disable_after_jobs(int queue, output bit okay);
    logic [31:0] status;
    bit answered;
    bit error;
    int answered_at;
    int start = cycle;
    do begin
      qreg_read(queue, 7, status);
    end while (status[15:8] != 0 && cycle - start < 1000);
    check(status[15:8] == 0, $sformatf(
          "queue %0d jobs in flight stay at %0d", queue, status[15:8]));
    okay = 1'b0;
    if (status[15:8] != 0) return;
    qreg_write_bounded(queue, 6, 0, 500, answered, error, answered_at);
    okay = answered && !error;
    check(answered, $sformatf("queue %0d disable with no job in flight not answered in 500 cycles",
                              queue));
    check(!answered || !error, $sformatf("queue %0d disable with no job in flight answered SLVERR",
                                         queue));
  endtask

  // The packet stayed in the ring unlaunched, unreleased and unread past. A
  // queue that is set up again passes the counts of its earlier runs.
  static task automatic check_left_in_ring(int queue, int index, pkt_type_e kind,
                                           int launches_earlier = 0, int releases_earlier = 0);
    logic [31:0] value;
    check(launches_of(queue, index) == launches_earlier, $sformatf(
          "queue %0d packet %0d launched after its queue left the active state", queue, index));
    check(releases_of(queue, index) == releases_earlier, $sformatf(
          "queue %0d packet %0d header released", queue, index));
    check(read_word32(slot_addr(queue, index)) [7:0] == 8'(kind), $sformatf(
          "queue %0d packet %0d left the ring", queue, index));
    qreg_read(queue, 9, value);
    check(value <= index, $sformatf(
          "queue %0d RD_INDEX %0d is past the unlaunched packet %0d", queue, value, index));
    check(read_word32(read_addr(queue)) <= index, "read index written back past the packet");
    check(read_beat(completion_addr(queue, index)) == '0, "record of an unlaunched packet");
  endtask

  // Recovery of section 14.2, then the packet must launch exactly once
  static task automatic restart_queue(int queue, int read_index, int write_index);
    logic [31:0] value;
    qreg_write(queue, 9, read_index);
    qreg_write(queue, 6, 1);
    qreg_read(queue, 10, value);
    check(value == read_index, $sformatf("FETCH_INDEX %0d after the enable", value));
    ring(queue, write_index);
  endtask

  static task automatic test_abort_withdraws_launch();
    beat_t packet;
    bit answered;
    bit error;
    bit okay;
    int answered_at;
    begin_test("abort_withdraws_launch");
    launch_hold = 1'b1;
    setup_queue(0, 3);
    packet = command_beat(0, 0, PktSort, 0);
    submit(0, 0, packet);
    ring(0, 1);
    wait_offered(0, 0);
    tick(5);

    fork
      watch_launch(0, 0);
    join_none
    qreg_write_bounded(0, 6, 2, 200, answered, error, answered_at);
    check(answered && !error, "abort not answered OKAY");
    tick(60);
    watch_on = 1'b0;
    tick(1);
    check_withdrawn("abort");
    check(left_active >= 0 && left_active <= answered_at, "abort answered before it took effect");
    expect_status(0, 2, StatusAborted);

    disable_after_jobs(0, okay);
    if (!okay) begin
      end_test();
      return;
    end
    expect_status(0, 0, StatusOk);
    check_left_in_ring(0, 0, PktSort);
    restart_queue(0, 0, 1);
    launch_hold = 1'b0;
    wait_launches(1);
    wait_idle();
    check(launched.size() == 1, $sformatf("%0d launches after the restart", launched.size()));
    check_launch(0, 0, 0, packet);
    check(releases_of(0, 0) == 1, "header release count after the restart");
    check(read_word32(read_addr(0)) == 1, "read index after the restart");
    end_test();
  endtask

  static task automatic test_job_error_withdraws_launch();
    beat_t packets[2];
    retire_t entry;
    bit okay;
    begin_test("job_error_withdraws_launch");
    sched_auto_retire = 1'b0;
    setup_queue(0, 3);
    for (int i = 0; i < 2; i++) packets[i] = command_beat(0, i, PktSort, 0);
    submit(0, 0, packets[0]);
    ring(0, 1);
    wait_launches(1);
    launch_hold = 1'b1;
    wait_read_index(0, 1);
    submit(0, 1, packets[1]);
    ring(0, 2);
    wait_offered(0, 1);
    tick(5);

    fork
      watch_launch(0, 1);
    join_none
    entry              = '0;
    entry.queue_id     = 0;
    entry.origin_queue = 0;
    entry.packet_index = 0;
    entry.status       = StatusInvalidDescriptor;
    entry.err_addr     = 64'h0000_0040_0000_0000;
    retire_queue.push_back(entry);
    tick(60);
    watch_on = 1'b0;
    tick(1);
    check_withdrawn("job error");
    check(retire_error_at >= 0, "job error not retired");
    check(left_active >= 0 && left_active <= retire_error_at + 1,
          "queue left the active state after the retire of the failed job");
    expect_status(0, 2, StatusInvalidDescriptor);

    disable_after_jobs(0, okay);
    if (!okay) begin
      end_test();
      return;
    end
    check_left_in_ring(0, 1, PktSort);
    restart_queue(0, 1, 2);
    launch_hold = 1'b0;
    wait_launches(2);
    retire_queue.push_back('{queue_id: 0, origin_queue: 0, resume: 0, packet_index: 1, job: 0,
                           status: StatusOk, err_addr: '0, cmpl_error: 1'b0, cmpl_addr: '0});
    wait_idle();
    check(launched.size() == 2, $sformatf("%0d launches after the restart", launched.size()));
    check_launch(1, 0, 1, packets[1]);
    check(releases_of(0, 1) == 1, "header release count after the restart");
    check(read_word32(read_addr(0)) == 2, "read index after the restart");
    end_test();
  endtask

  static task automatic test_bad_doorbell_withdraws_launch();
    beat_t packet;
    bit okay;
    begin_test("bad_doorbell_withdraws_launch");
    launch_hold = 1'b1;
    setup_queue(0, 3);
    packet = command_beat(0, 0, PktSort, 0);
    submit(0, 0, packet);
    ring(0, 1);
    wait_offered(0, 0);
    tick(5);

    fork
      watch_launch(0, 0);
    join_none
    ring(0, 20);
    tick(60);
    watch_on = 1'b0;
    tick(1);
    check_withdrawn("over-range doorbell");
    expect_status(0, 2, StatusBadDoorbell);
    check(logged_code(0, StatusBadDoorbell), "over-range doorbell not logged");

    disable_after_jobs(0, okay);
    if (!okay) begin
      end_test();
      return;
    end
    check_left_in_ring(0, 0, PktSort);
    restart_queue(0, 0, 1);
    launch_hold = 1'b0;
    wait_launches(1);
    wait_idle();
    check(launched.size() == 1, $sformatf("%0d launches after the restart", launched.size()));
    check_launch(0, 0, 0, packet);
    check(releases_of(0, 0) == 1, "header release count after the restart");
    check(read_word32(read_addr(0)) == 1, "read index after the restart");
    end_test();
  endtask

  // The header release of packet 0 is held and then fails while packet 1
  // waits in the launch register
  static task automatic test_release_error_withdraws_launch();
    beat_t packets[2];
    int start;
    bit okay;
    begin_test("release_error_withdraws_launch");
    sched_auto_retire = 1'b0;
    write_hold = 1'b1;
    setup_queue(0, 3);
    fail_writes_to[slot_addr(0, 0)>>6] = 1'b1;
    for (int i = 0; i < 2; i++) begin
      packets[i] = command_beat(0, i, PktSort, 0);
      submit(0, i, packets[i]);
    end
    ring(0, 2);
    wait_launches(1);
    launch_hold = 1'b1;
    wait_offered(0, 1);
    check(launched.size() == 1, "second packet launched before the hold");
    start = cycle;
    while (wr_pending.size() == 0 && cycle - start < 200) @(posedge clk);
    check(wr_pending.size() > 0, "header release of packet 0 not issued");
    tick(5);

    fork
      watch_launch(0, 1);
    join_none
    write_hold = 1'b0;
    tick(60);
    watch_on = 1'b0;
    tick(1);
    check_withdrawn("header release error");
    check(write_error_at >= 0, "no error response on the header release");
    check(left_active >= 0 && left_active <= write_error_at + 1,
          "queue left the active state after the error response");
    expect_status(0, 2, StatusMemoryError);
    check(logged_code(0, StatusMemoryError), "header release error not logged");

    disable_after_jobs(0, okay);
    if (!okay) begin
      end_test();
      return;
    end
    check_left_in_ring(0, 1, PktSort);
    fail_writes_to.delete();
    restart_queue(0, 1, 2);
    launch_hold = 1'b0;
    wait_launches(2);
    retire_queue.push_back('{queue_id: 0, origin_queue: 0, resume: 0, packet_index: 1, job: 0,
                           status: StatusOk, err_addr: '0, cmpl_error: 1'b0, cmpl_addr: '0});
    wait_idle();
    check(launched.size() == 2, $sformatf("%0d launches after the restart", launched.size()));
    check_launch(1, 0, 1, packets[1]);
    check(releases_of(0, 1) == 1, "header release count after the restart");
    check(read_word32(read_addr(0)) == 2, "read index after the restart");
    end_test();
  endtask

  // opw_sched raises launch_ready_i for one cycle, k cycles after the handshake
  // of the abort request, on queue k - 1. The pulse falls before, on and after
  // the cycle t in which the abort applies. A packet taken in cycle t or
  // earlier has launched, is released and ends ABORTED by the abort note, and
  // whether one offered up to cycle t is taken is free. After cycle t it must
  // not be taken.
  static task automatic test_abort_meets_launch_ready();
    beat_t packet;
    bit answered;
    bit error;
    bit okay;
    int answered_at;
    int accepted_at;
    int pulse;
    int applied;
    int on_cycle = 0;
    int cycle_before = 0;
    int launched_count = 0;
    int withdrawn_count = 0;
    int start;
    logic [31:0] value;
    begin_test("abort_meets_launch_ready");
    sched_auto_retire = 1'b0;
    launch_hold = 1'b1;
    for (int k = 1; k <= 5; k++) begin
      int q = k - 1;
      setup_queue(q, 2);
      packet = command_beat(q, 0, PktSort, 0);
      submit(q, 0, packet);
      ring(q, 1);
      wait_offered(q, 0);
      tick(3);

      fork
        watch_launch(q, 0);
      join_none
      software_abort[q] = 1'b1;
      qreg_req_valid <= 1'b1;
      qreg_req.write <= 1'b1;
      qreg_req.queue_id <= queue_id_t'(q);
      qreg_req.word <= 4'd6;
      qreg_req.wdata <= 32'd2;
      do @(negedge clk); while (!qreg_req_ready);
      accepted_at  = cycle;
      launch_pulse = accepted_at + k;
      @(posedge clk);
      qreg_req_valid <= 1'b0;
      start = cycle;
      do @(negedge clk); while (!qreg_rsp_valid && cycle - start < 200);
      check(qreg_rsp_valid && !qreg_rsp.error, "abort not answered OKAY");
      @(posedge clk);
      tick(60);
      watch_on = 1'b0;
      tick(1);
      launch_pulse = -1;

      pulse   = accepted_at + k;
      applied = left_active - 1;
      check(left_active >= 0, $sformatf("queue %0d stayed active", q));
      if (pulse == applied) on_cycle++;
      if (pulse == applied - 1) cycle_before++;
      $display("  queue %0d: launch_ready_i in cycle %0d, abort applied in cycle %0d, %0s", q,
               pulse, applied, taken_count > 0 ? "launched" : "not launched");

      if (pulse <= applied && taken_count > 0) begin
        launched_count++;
        check(taken_count == 1 && taken_at == pulse, $sformatf(
              "queue %0d: packet taken %0d times, last in cycle %0d, with launch_ready_i in cycle %0d",
              q, taken_count, taken_at, pulse));
        check(launch_reports == 1, $sformatf("queue %0d: %0d launch events", q, launch_reports));
        check(note_at > taken_at, $sformatf(
              "queue %0d: abort note in cycle %0d does not follow the launch in cycle %0d", q,
              note_at, taken_at));
        check(launches_of(q, 0) == 1, $sformatf("queue %0d: packet not launched once", q));
        wait_record(completion_addr(q, 0), 500);
        check_record(completion_addr(q, 0), StatusAborted, q, 0);
        disable_after_jobs(q, okay);
        if (!okay) break;
        check(releases_of(q, 0) == 1, $sformatf("queue %0d: launched packet not released", q));
        qreg_read(q, 9, value);
        check(value == 1, $sformatf("queue %0d: RD_INDEX %0d after the launch", q, value));
      end else begin
        withdrawn_count++;
        check_withdrawn($sformatf("queue %0d abort before launch_ready_i", q));
        disable_after_jobs(q, okay);
        if (!okay) break;
        check_left_in_ring(q, 0, PktSort);
      end
    end
    check(on_cycle > 0 && cycle_before > 0, $sformatf(
          "launch_ready_i met the abort cycle %0d times and the cycle before %0d times", on_cycle,
          cycle_before));
    check(launched_count > 0 && withdrawn_count > 0, $sformatf(
          "%0d packets launched and %0d withdrawn around the abort", launched_count,
          withdrawn_count));
    end_test();
  endtask

  // A disable of an active queue with no job in flight takes back the packet
  // that waits for opw_sched and answers OKAY. The packet stays in the ring.
  static task automatic test_disable_recalls_launch();
    beat_t packet;
    bit answered;
    bit error;
    int answered_at;
    begin_test("disable_recalls_launch");
    launch_hold = 1'b1;
    setup_queue(0, 3);
    packet = command_beat(0, 0, PktSort, 0);
    submit(0, 0, packet);
    ring(0, 1);
    wait_offered(0, 0);
    tick(5);

    fork
      watch_launch(0, 0);
    join_none
    qreg_write_bounded(0, 6, 0, 200, answered, error, answered_at);
    check(answered, "disable of an active queue with a packet waiting not answered in 200 cycles");
    check(!error, "disable of an active queue with no job in flight answered SLVERR");
    launch_hold = 1'b0;
    tick(60);
    watch_on = 1'b0;
    tick(1);
    check(taken_count == 0, $sformatf("packet taken in cycle %0d after the disable", taken_at));
    check(last_offered < answered_at, $sformatf(
          "packet still offered in cycle %0d, disable answered in cycle %0d", last_offered,
          answered_at));
    check(launch_reports == 0, $sformatf("%0d launch events", launch_reports));
    expect_status(0, 0, StatusOk);
    check_left_in_ring(0, 0, PktSort);

    restart_queue(0, 0, 1);
    wait_launches(1);
    wait_idle();
    check(launched.size() == 1, $sformatf("%0d launches after the restart", launched.size()));
    check_launch(0, 0, 0, packet);
    check(releases_of(0, 0) == 1, "header release count after the restart");
    check(read_word32(read_addr(0)) == 1, "read index after the restart");
    end_test();
  endtask

  // Clearing the block enable takes back the packet that waits for opw_sched,
  // and nothing launches until the enable is set again, even with opw_sched
  // ready. The packet then launches once.
  static task automatic test_enable_clear_recalls_launch();
    beat_t packet;
    int cleared_at;
    begin_test("enable_clear_recalls_launch");
    launch_hold = 1'b1;
    setup_queue(0, 3);
    packet = command_beat(0, 0, PktSort, 0);
    submit(0, 0, packet);
    ring(0, 1);
    wait_offered(0, 0);
    tick(5);

    fork
      watch_launch(0, 0);
    join_none
    @(posedge clk);
    enable <= 1'b0;
    @(negedge clk);
    cleared_at = cycle;
    tick(2);
    launch_hold = 1'b0;
    tick(100);
    watch_on = 1'b0;
    tick(1);
    check(taken_count == 0, $sformatf(
          "packet taken in cycle %0d, enable cleared in cycle %0d", taken_at, cleared_at));
    check(last_offered <= cleared_at, $sformatf(
          "packet still offered in cycle %0d, enable cleared in cycle %0d", last_offered,
          cleared_at));
    check(launch_reports == 0, $sformatf("%0d launch events while disabled", launch_reports));
    check(launches_of(0, 0) == 0 && releases_of(0, 0) == 0, "packet launched while disabled");

    @(posedge clk);
    enable <= 1'b1;
    wait_launches(1);
    wait_idle();
    check(launched.size() == 1, $sformatf("%0d launches after the enable", launched.size()));
    check_launch(0, 0, 0, packet);
    check(releases_of(0, 0) == 1, "header release count after the enable");
    end_test();
  endtask

  // Queue 1 rings a barrier packet, and queue 0, whose command packet waits
  // in the launch register, is aborted a few cycles later, so the barrier is
  // picked before, beside and after the abort
  static task automatic test_barrier_passes_aborted_launch();
    addr_t zero_signal = addr_t'(SignalBase + 32'h2000);
    beat_t packet;
    bit answered;
    bit error;
    bit okay;
    int answered_at;
    int completed = 0;
    int barrier_first = 0;
    int barrier_later = 0;
    begin_test("barrier_passes_aborted_launch");
    poll_interval = 16;
    setup_queue(0, 5);
    setup_queue(1, 5);
    set_signal(zero_signal, 0);
    for (int i = 0; i < 20; i++) begin
      addr_t record = addr_t'(RecordBase + 32'h5_0000 + i * 64);
      launch_hold = 1'b1;
      packet = command_beat(0, i, PktSort, 0);
      submit(0, i, packet);
      ring(0, i + 1);
      wait_offered(0, i);
      submit(1, i, barrier_beat(PktBarrierAnd, zero_signal, 0, 0, record));

      fork
        watch_launch(0, i);
      join_none
      ring(1, i + 1);
      tick(i);
      qreg_write_bounded(0, 6, 2, 200, answered, error, answered_at);
      check(answered && !error, "abort not answered OKAY");
      tick(60);
      watch_on = 1'b0;
      tick(1);

      wait_record(record);
      check_record(record, StatusOk, 1, i);
      wait_read_index(1, i + 1);
      expect_status(1, 1, StatusOk);
      // With launch_ready_i low, the only launch event is the barrier's
      check(first_report_at >= 0, "barrier launch not reported");
      if (first_report_at >= 0 && left_active >= 0) begin
        $display("  abort %0d cycles after the barrier doorbell: barrier launch at t %0d", i,
                 first_report_at - (left_active - 1));
        if (first_report_at < left_active - 1) barrier_first++;
        else barrier_later++;
      end
      check_withdrawn($sformatf("abort %0d cycles after the barrier doorbell", i), 1'b0);
      disable_after_jobs(0, okay);
      if (!okay) break;
      check_left_in_ring(0, i, PktSort);
      restart_queue(0, i, i + 1);
      launch_hold = 1'b0;
      wait_launches(i + 1);
      wait_idle();
      check(launches_of(0, i) == 1, $sformatf("packet %0d not launched once", i));
      check(releases_of(0, i) == 1, $sformatf("packet %0d not released once", i));
      software_abort.delete(0);
      completed++;
    end
    check(launched.size() == completed, $sformatf(
          "%0d launches for %0d restarted packets", launched.size(), completed));
    check(completed < 20 || (barrier_first > 0 && barrier_later > 0), $sformatf(
          "barrier launched before the abort %0d times and after it %0d times", barrier_first,
          barrier_later));
    end_test();
  endtask

  // A job error retired a growing number of cycles after the doorbell of the
  // queue's next packet, a command packet in the first half of the runs and
  // a barrier packet in the second. The read latency is fixed, so the error
  // steps one cycle at a time across the pick, the data stage and the launch
  // register. A packet either launches by the cycle of the error or stays in
  // the ring.
  static task automatic test_error_at_pick();
    localparam int Offsets = 24;
    addr_t   zero_signal = addr_t'(SignalBase + 32'h2400);
    beat_t   packet;
    retire_t entry;
    bit      barrier;
    int      delay;
    int      queue;
    bit      okay;
    int      launched_at;
    int      launches_earlier;
    int      releases_earlier;
    int      expected;
    int      launched_first[2] = '{0, 0};
    int      withdrawn[2] = '{0, 0};
    begin_test("error_at_pick");
    sched_auto_retire = 1'b0;
    read_latency_min  = 4;
    read_latency_max  = 4;
    set_signal(zero_signal, 0);
    for (int n = 0; n < 2 * Offsets; n++) begin
      queue    = n % Cfg.NumQueues;
      barrier  = n >= Offsets;
      delay    = n % Offsets;
      expected = launched.size() + 1;
      if (n >= Cfg.NumQueues) begin
        disable_after_jobs(queue, okay);
        if (!okay) break;
        write_beat(completion_addr(queue, 1), '0, '1);
        write_beat(read_addr(queue), '0, '1);
      end
      setup_queue(queue, 3);
      submit(queue, 0, command_beat(queue, 0, PktSort, 0));
      ring(queue, 1);
      wait_launches(expected);
      packet = barrier ? barrier_beat(PktBarrierAnd, zero_signal, 0, 0, completion_addr(queue, 1))
                       : command_beat(queue, 1, PktSort, 0);
      submit(queue, 1, packet);
      launches_earlier = launches_of(queue, 1);
      releases_earlier = releases_of(queue, 1);

      fork
        watch_launch(queue, 1);
      join_none
      ring(queue, 2);
      tick(delay);
      entry              = '0;
      entry.queue_id     = queue_id_t'(queue);
      entry.origin_queue = queue_id_t'(queue);
      entry.packet_index = 0;
      entry.status       = StatusInvalidDescriptor;
      retire_queue.push_back(entry);
      tick(60);
      watch_on = 1'b0;
      tick(1);

      launched_at = barrier ? first_report_at : taken_at;
      check(left_active >= 0, $sformatf("queue %0d stayed active", queue));
      check(launch_reports <= 1, $sformatf("queue %0d: %0d launch events", queue, launch_reports));
      if (launched_at >= 0) begin
        check(launched_at < left_active, $sformatf(
              "queue %0d packet 1 launched in cycle %0d, after the error in cycle %0d", queue,
              launched_at, left_active - 1));
        launched_first[barrier]++;
      end else begin
        check(launch_reports == 0, $sformatf("queue %0d: launch event of a withdrawn packet",
                                             queue));
        check(last_offered <= left_active, $sformatf(
              "queue %0d packet 1 offered in cycle %0d, after the error in cycle %0d", queue,
              last_offered, left_active - 1));
        check_left_in_ring(queue, 1, barrier ? PktBarrierAnd : PktSort, launches_earlier,
                           releases_earlier);
        withdrawn[barrier]++;
      end
      expect_status(queue, 2, StatusInvalidDescriptor);
    end
    foreach (withdrawn[kind]) begin
      $display("  %s packets: %0d launched by the cycle of the error, %0d withdrawn",
               kind ? "barrier" : "command", launched_first[kind], withdrawn[kind]);
      check(launched_first[kind] > 0 && withdrawn[kind] > 0,
            "the error offsets do not straddle the launch");
    end
    end_test();
  endtask

  static task automatic run_test(int test);
    case (test)
      0: test_launch_order_and_release();
      1: test_dispatch_latency();
      2: test_invalid_backoff();
      3: test_stale_doorbell_back_to_back();
      4: test_bad_doorbell();
      5: test_malformed_and_fetch_error();
      6: test_barrier_bit();
      7: test_resume_retires_first();
      8: test_held_blocks_barrier_bit();
      9: test_barriers();
      10: test_abort();
      11: test_restart_during_fetch();
      12: test_register_rules();
      13: test_reset_mid_traffic();
      14: random_traffic(1, 4, 24, 0);
      15: random_traffic(2, 6, 20, 25);
      16: random_traffic(3, 8, 16, 40);
      17: random_mixed(4, 8, 24, 30);
      18: random_mixed(5, 8, 24, 60);
      19: test_job_error_stops_queue();
      20: test_doorbell_log_latency();
      21: test_job_error_address();
      22: test_record_error_entries();
      23: test_backoff_beside_disable();
      24: test_disable_meets_fetch();
      25: test_abort_meets_signal_read();
      26: test_read_only_words();
      27: test_held_ok_resume_only();
      28: test_abort_withdraws_launch();
      29: test_job_error_withdraws_launch();
      30: test_bad_doorbell_withdraws_launch();
      31: test_release_error_withdraws_launch();
      32: test_abort_meets_launch_ready();
      33: test_barrier_passes_aborted_launch();
      34: test_disable_recalls_launch();
      35: test_enable_clear_recalls_launch();
      36: test_error_at_pick();
      default: ;
    endcase
  endtask

  // Each test runs beside a watchdog that counts the cycles since the test
  // began. A hung test fails, and the next test starts from reset.
  static task automatic run_guarded(int test);
    timed_out = 1'b0;
    fork
      run_test(test);
      begin
        while (cycle - test_start < TestWatchdog) @(posedge clk);
        timed_out = 1'b1;
      end
    join_any
    disable fork;
    if (timed_out) begin
      check(0, $sformatf("watchdog after %0d cycles", TestWatchdog));
      end_test();
    end
  endtask

endclass
