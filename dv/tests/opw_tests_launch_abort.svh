  // =============================================================================
  // opw_tests_launch_abort.svh : Queue errors against packets waiting for launch
  // =============================================================================

  // =============================================================================
  // Shared steps
  // =============================================================================

  localparam int HeldDescriptorLatency = 1500;

  typedef struct {
    int   queue;
    int   index;
    job_t job;
  } placed_t;

  function bit all_recorded(input placed_t packets[$]);
    foreach (packets[i])
      if (tb_host_read(ring_pasid[packets[i].queue], packets[i].job.completion, 8) == 1) return 0;
    return 1;
  endfunction

  task expect_all_ok(input placed_t packets[$]);
    foreach (packets[i]) expect_signal(packets[i].queue, packets[i].job, 0);
  endtask

  // SORTs of 1 to 20 rows on count queues from first on, whose descriptor
  // reads take HeldDescriptorLatency cycles. The scheduler takes no further
  // launch while they are outstanding.
  task hold_scheduler(input int first, input int count, output placed_t held[$]);
    placed_t packet;
    table_t  table_value;
    held.delete();
    for (int q = first; q < first + count; q++) begin
      packet.queue = q;
      small_sort(q, $urandom_range(1, 20), packet.job, table_value);
      tb_latency_range(ring_pasid[q], packet.job.descriptor, 512, HeldDescriptorLatency, -1);
      submit(q, job_packet(PktSort, 0, packet.job), 1, packet.index);
      held.push_back(packet);
    end
  endtask

  // SORT of 1 to 20 rows on queue q. Watch 5 sees the fetch and the header
  // release of its slot and watch 6 its completion record.
  task place_watched_sort(input int q, output placed_t packet);
    table_t table_value;
    packet.queue = q;
    small_sort(q, $urandom_range(1, 20), packet.job, table_value);
    tb_watch(5, ring_pasid[q], slot_va(q, next_index[q]), 64);
    tb_watch(6, ring_pasid[q], packet.job.completion, 64);
    submit(q, job_packet(PktSort, 0, packet.job), 1, packet.index);
  endtask

  // Waits until the fetch of the watched slot has returned
  task wait_fetched(input string what, output longint fetch_cycle);
    int guard = 0;
    while (tb_watch_cycle(5, 0, 0) < 0 && guard < 2000) begin
      step();
      guard++;
    end
    fetch_cycle = tb_watch_cycle(5, 0, 0);
    if (fetch_cycle < 0) fail({what, " never fetched"});
  endtask

  task expect_no_job(input int q, input string what);
    logic [31:0] status;
    reg_read(queue_reg(q, QwStatus), status);
    if (status[15:8] != 0)
      fail($sformatf("case not reached: queue %0d shows %0d jobs in flight %s", q, status[15:8],
                     what));
  endtask

  task wait_error_state(input int q, input string what);
    logic [31:0] status;
    int          guard = 0;
    do begin
      reg_read(queue_reg(q, QwStatus), status);
      guard++;
    end while (status[1:0] != QueueError && guard < 2000);
    if (status[1:0] != QueueError) fail($sformatf("queue %0d never entered the error state %s", q,
                                                  what));
  endtask

  // Reads STATUS of the queue of the waiting packet until every held packet
  // has its record and 300 cycles more have passed. The queue must stay in
  // the error state with code, and its jobs in flight must never rise.
  // first_jobs is the count of the first read, and idle_launched tells
  // whether the waiting packet had its record when no job was first in flight.
  task watch_error_state(input placed_t waiting, input int code, input placed_t held[$],
                         output int first_jobs, output bit idle_seen, output bit idle_launched);
    logic [31:0] status;
    longint      done_cycle = -1;
    int          previous = -1;
    bit          reported = 0;
    int          q = waiting.queue;
    idle_seen = 0;
    idle_launched = 0;
    while (done_cycle < 0 || vif.cycle < done_cycle + 300) begin
      reg_read(queue_reg(q, QwStatus), status);
      if (previous < 0) first_jobs = int'(status[15:8]);
      if (!reported && (status[1:0] != QueueError || status[31:16] != code)) begin
        fail($sformatf("queue %0d STATUS 0x%08h, expected the error state with code %0d", q,
                       status, code));
        reported = 1;
      end
      if (previous >= 0 && int'(status[15:8]) > previous)
        fail($sformatf("queue %0d in the error state: jobs in flight rose from %0d to %0d", q,
                       previous, status[15:8]));
      if (status[15:8] == 0 && !idle_seen) begin
        idle_seen = 1;
        idle_launched = tb_host_read(ring_pasid[q], waiting.job.completion, 8) != 1;
      end
      previous = int'(status[15:8]);
      if (done_cycle < 0 && all_recorded(held)) done_cycle = vif.cycle;
    end
  endtask

  // The packet never launched: its header is in place and it has no record.
  // The read index stops at stop_index, which is the waiting packet unless an
  // earlier packet of the queue failed its header release. since is the cycle
  // the queue stopped.
  task expect_left_in_ring(input placed_t waiting, input longint since, input string what,
                           input int stop_index);
    logic [31:0] value;
    int          q = waiting.queue;
    int          pasid = ring_pasid[q];
    longint      release_cycle = tb_watch_cycle(5, 1, 0);
    longint      record_cycle = tb_watch_cycle(6, 1, 0);
    if (release_cycle >= 0)
      fail($sformatf("%s: header of packet %0d released at %0d, %0d cycles after the queue stopped",
                     what, waiting.index, release_cycle, release_cycle - since));
    if (record_cycle >= 0)
      fail($sformatf("%s: record of packet %0d written at %0d (%0d cycles after), signal %0d", what,
                     waiting.index, record_cycle, record_cycle - since,
                     tb_host_read(pasid, waiting.job.completion, 8)));
    expect_equal({what, ": header left in the ring"},
                 tb_host_read(pasid, slot_va(q, waiting.index), 2), header(PktSort, 0));
    expect_equal({what, ": signal of the packet left in the ring"},
                 tb_host_read(pasid, waiting.job.completion, 8), 1);
    value = 32'(tb_host_read(pasid, rdidx_va[q], 4));
    if (int'(value) - stop_index > 0)
      fail($sformatf("%s: read index %0d written back past packet %0d", what, value, stop_index));
    reg_read(queue_reg(q, QwRdIndex), value);
    expect_equal({what, ": RD_INDEX"}, value, stop_index);
  endtask

  // Disable once no job is in flight, then run the packet from the ring again
  task recover_queue(input placed_t waiting, input string what);
    logic [ 1:0] resp;
    logic [31:0] value;
    int          q = waiting.queue;
    axil_write(queue_reg(q, QwCtrl), 0, resp);
    expect_equal({what, ": response to the disable"}, resp, 2'b00);
    reg_read(queue_reg(q, QwStatus), value);
    expect_equal({what, ": STATUS after the disable"}, value, 0);
    if (failures != 0) return;
    void'(tb_disabled(q, waiting.index));
    reg_write(queue_reg(q, QwRdIndex), waiting.index);
    reg_write(queue_reg(q, QwCtrl), 1);
    tb_queue_enable(q, 1);
    ring_doorbell(q, waiting.index + 1);
    expect_signal(q, waiting.job, 0);
  endtask

  // =============================================================================
  // Abort while the scheduler is held
  // =============================================================================

  // Seven queues of two slots get one SORT each. The first six launch and hold
  // the scheduler with their descriptor reads, so the seventh waits fetched.
  // Its queue is aborted 120 or 190 cycles after the fetch. With no job in
  // flight after the abort's B response, the packet must stay in the ring and
  // no job may appear while the queue is in the error state. In the last round
  // the queue is disabled at once, which must answer OKAY. Each packet then
  // runs once with OK from the same RD_INDEX.
  task test_abort_waiting_for_scheduler();
    int          delays[3] = '{120, 190, 190};
    placed_t     held[$];
    placed_t     waiting;
    logic [ 1:0] resp;
    logic [31:0] status;
    longint      fetch_cycle;
    longint      abort_cycle;
    int          first_jobs;
    bit          idle_seen;
    bit          idle_launched;
    int          q;
    void'($urandom(seed));
    setup_queues(21, 1);
    tb_set_latency(8, 6, 5);

    foreach (delays[round]) begin
      q = 7 * round + 6;
      hold_scheduler(7 * round, 6, held);
      place_watched_sort(q, waiting);
      wait_fetched("the seventh packet", fetch_cycle);
      while (vif.cycle < fetch_cycle + 100) step();
      expect_no_job(q, "100 cycles after its fetch");
      if (failures != 0) return;

      while (vif.cycle < fetch_cycle + delays[round]) step();
      tb_abort(q);
      reg_write(queue_reg(q, QwCtrl), 2);
      abort_cycle = vif.cycle;
      reg_read(queue_reg(q, QwStatus), status);
      first_jobs = int'(status[15:8]);
      expect_equal($sformatf("queue %0d state after the abort", q), status[1:0], QueueError);
      expect_equal($sformatf("queue %0d code after the abort", q), status[31:16], CodeAborted);
      $display("round %0d: fetch at %0d, abort B response at %0d, %0d jobs in flight", round,
               fetch_cycle, abort_cycle, first_jobs);

      if (first_jobs != 0) begin
        // Launched before the abort took effect
        expect_signal(q, waiting.job, -CodeAborted);
        expect_all_ok(held);
        wait_queue_idle(q, -1);
        reg_write(queue_reg(q, QwCtrl), 0);
        tb_queue_enable(q, 0);
      end else if (round == 2) begin
        axil_write(queue_reg(q, QwCtrl), 0, resp);
        $display("round %0d: disable answered %0d, %0d cycles after the abort", round, resp,
                 vif.cycle - abort_cycle);
        expect_equal($sformatf("response to the disable of queue %0d after the abort", q), resp,
                     2'b00);
        if (failures != 0) return;
        expect_all_ok(held);
        wait_cycles(300);
        expect_left_in_ring(waiting, abort_cycle, $sformatf("queue %0d", q), waiting.index);
        reg_read(queue_reg(q, QwStatus), status);
        expect_equal($sformatf("queue %0d STATUS after the disable", q), status, 0);
        if (failures != 0) return;
        void'(tb_disabled(q, waiting.index));
        reg_write(queue_reg(q, QwRdIndex), waiting.index);
        reg_write(queue_reg(q, QwCtrl), 1);
        tb_queue_enable(q, 1);
        ring_doorbell(q, waiting.index + 1);
        expect_signal(q, waiting.job, 0);
      end else begin
        watch_error_state(waiting, CodeAborted, held, first_jobs, idle_seen, idle_launched);
        expect_left_in_ring(waiting, abort_cycle, $sformatf("queue %0d", q), waiting.index);
        expect_all_ok(held);
        if (failures != 0) return;
        recover_queue(waiting, $sformatf("queue %0d", q));
      end
      if (failures != 0) return;
      tb_latency_clear();

      collect_log();
      expect_abort_log(q, 0, first_jobs != 0 ? 1 : 0);
      expect_no_more_log($sformatf("after round %0d", round));
    end
    drain();
  endtask

  // =============================================================================
  // Abort while the job table is full
  // =============================================================================

  // Queues 0 to 15 get one small SORT each. The input read of queue 0 takes
  // 2,000 cycles, so it holds the sort engine and the other 15 jobs wait
  // launched behind it. The 16 jobs fill the job table, and a SORT on a
  // further queue waits fetched until the retire of queue 0 frees an entry.
  // The waiting queue is aborted 0 to 90 cycles after the record of queue 0
  // lands. A packet not in flight after the abort's B response must stay in
  // the ring, and one in flight must end ABORTED.
  task test_abort_waiting_for_job_entry();
    int          rounds = 16;
    placed_t     fillers[$];
    placed_t     filler;
    placed_t     waiting;
    table_t      table_value;
    logic [31:0] status;
    longint      fetch_cycle;
    longint      abort_cycle;
    int          in_flight;
    int          first_jobs;
    bit          idle_seen;
    bit          idle_launched;
    int          launched = 0;
    int          left = 0;
    int          q;
    void'($urandom(seed));
    setup_queues(16 + rounds, 2);
    tb_set_latency(8, 6, 5);

    for (int round = 0; round < rounds; round++) begin
      q = 16 + round;
      fillers.delete();
      tb_latency_clear();
      for (int f = 0; f < 16; f++) begin
        filler.queue = f;
        small_sort(f, $urandom_range(1, 20), filler.job, table_value);
        if (f == 0) tb_latency_range(ring_pasid[0], table_value.column[0].base, 4096, 2000, -1);
        submit(f, job_packet(PktSort, 0, filler.job), 1, filler.index);
        fillers.push_back(filler);
      end
      foreach (fillers[f]) wait_launched(f, fillers[f].index, "a filler SORT");
      place_watched_sort(q, waiting);
      wait_fetched("the SORT behind the full job table", fetch_cycle);
      wait_cycles(50);
      expect_no_job(q, "with the job table full");
      in_flight = 0;
      for (int f = 0; f < 16; f++) begin
        reg_read(queue_reg(f, QwStatus), status);
        in_flight += int'(status[15:8]);
      end
      if (tb_host_read(ring_pasid[0], fillers[0].job.completion, 8) != 1)
        fail("case not reached: the record of queue 0 landed before the waiting SORT was fetched");
      if (failures != 0) return;

      while (tb_host_read(ring_pasid[0], fillers[0].job.completion, 8) == 1) step();
      wait_cycles(6 * round);
      tb_abort(q);
      reg_write(queue_reg(q, QwCtrl), 2);
      abort_cycle = vif.cycle;
      watch_error_state(waiting, CodeAborted, fillers, first_jobs, idle_seen, idle_launched);
      $display("round %0d: %0d filler jobs in flight, abort %0d cycles after the record", round,
               in_flight, 6 * round);
      $display("round %0d: %0d jobs in flight after the abort", round, first_jobs);
      if (first_jobs != 0) begin
        launched++;
        expect_signal(q, waiting.job, -CodeAborted);
      end else begin
        left++;
        expect_left_in_ring(waiting, abort_cycle, $sformatf("queue %0d", q), waiting.index);
      end
      expect_all_ok(fillers);
      collect_log();
      expect_abort_log(q, 0, first_jobs != 0 ? 1 : 0);
      expect_no_more_log($sformatf("after round %0d", round));
      if (failures != 0) return;
    end
    $display("aborts: %0d packets launched before the abort, %0d left in the ring", launched, left);
    tb_latency_clear();
    drain();
  endtask

  // =============================================================================
  // Errors of the queue while its next packet waits
  // =============================================================================

  // Checks after the queue of the waiting packet entered the error state. A
  // packet that launched before it ends QUEUE_ERROR, any other stays in the ring.
  task expect_waiting_outcome(input placed_t waiting, input int code, input placed_t held[$],
                              input string what, input int stop_index);
    longint error_cycle = vif.cycle;
    int     first_jobs;
    bit     idle_seen;
    bit     idle_launched;
    $display("%s: error state seen at %0d", what, error_cycle);
    watch_error_state(waiting, code, held, first_jobs, idle_seen, idle_launched);
    if (!idle_seen) begin
      fail($sformatf("%s: queue %0d never showed the error state with no job in flight", what,
                     waiting.queue));
    end else if (idle_launched) begin
      expect_signal(waiting.queue, waiting.job, -CodeQueueError);
    end else begin
      expect_left_in_ring(waiting, error_cycle, what, stop_index);
    end
  endtask

  // Two rounds of seven queues. Queue 7 r gets a first SORT that fails on its
  // own, a MEMORY_ERROR on its input read after 400 cycles or an
  // INVALID_DESCRIPTOR after a descriptor read of 600 cycles. Six further
  // queues then hold the scheduler, and the second SORT of the queue waits
  // fetched while the first ends.
  task test_job_error_stops_waiting_packet();
    int      codes[2] = '{CodeMemoryError, CodeInvalidDescriptor};
    placed_t held[$];
    placed_t first;
    placed_t waiting;
    table_t  table_value;
    longint  fetch_cycle;
    int      q;
    int      pasid;
    void'($urandom(seed));
    setup_queues(14, 1);
    tb_set_latency(8, 6, 5);

    foreach (codes[round]) begin
      q = 7 * round;
      pasid = ring_pasid[q];
      first.queue = q;
      small_sort(q, 20, first.job, table_value);
      if (codes[round] == CodeMemoryError) begin
        tb_error_range(pasid, table_value.column[0].base, 64);
        tb_latency_range(pasid, table_value.column[0].base, 4096, 400, -1);
      end else begin
        tb_host_write(pasid, first.job.descriptor + 4, 0, 1);
        tb_latency_range(pasid, first.job.descriptor, 512, 600, -1);
      end
      submit(q, job_packet(PktSort, 0, first.job), 1, first.index);
      wait_launched(q, first.index, "the first SORT");
      hold_scheduler(q + 1, 6, held);
      place_watched_sort(q, waiting);
      wait_fetched("the second SORT", fetch_cycle);

      wait_error_state(q, "after the error of the first SORT");
      expect_waiting_outcome(waiting, codes[round], held, $sformatf("queue %0d", q),
                             waiting.index);
      expect_signal(q, first.job, -codes[round]);
      expect_all_ok(held);
      collect_log();
      expect_log_entry(q, codes[round], first.index,
                       codes[round] == CodeMemoryError ? -1 : first.job.descriptor);
      expect_no_more_log($sformatf("after round %0d", round));
      if (failures != 0) return;
      tb_latency_clear();
      tb_error_clear();
    end
    drain();
  endtask

  // Six queues hold the scheduler and the SORT of queue 6 waits fetched. A
  // doorbell of 5 on the two-slot ring is over range, so the queue enters the
  // error state with BAD_DOORBELL, and the packet must stay in the ring. It
  // then runs once with OK after the recovery.
  task test_bad_doorbell_stops_waiting_packet();
    placed_t held[$];
    placed_t waiting;
    longint  fetch_cycle;
    void'($urandom(seed));
    setup_queues(7, 1);
    tb_set_latency(8, 6, 5);
    hold_scheduler(0, 6, held);
    place_watched_sort(6, waiting);
    wait_fetched("the seventh packet", fetch_cycle);
    while (vif.cycle < fetch_cycle + 100) step();
    expect_no_job(6, "100 cycles after its fetch");
    if (failures != 0) return;

    ring_doorbell(6, 5);
    expect_waiting_outcome(waiting, CodeBadDoorbell, held, "queue 6", waiting.index);
    expect_all_ok(held);
    collect_log();
    expect_log_entry(6, CodeBadDoorbell, 5, 0);
    expect_no_more_log("after the bad doorbell");
    if (failures != 0) return;
    tb_latency_clear();
    recover_queue(waiting, "queue 6");
    drain();
  endtask

  // The header release of the first SORT of queue 0 gets an error response
  // after 500 cycles. Six queues hold the scheduler meanwhile, and the second
  // SORT of queue 0 waits fetched. The queue enters the error state with
  // MEMORY_ERROR at the release address, and the second SORT must stay in the
  // ring. The failed release writes nothing, so slot 0 still holds the header
  // of the first SORT, and the read index stays at that packet.
  task test_release_error_stops_waiting_packet();
    placed_t     held[$];
    placed_t     first;
    placed_t     waiting;
    table_t      table_value;
    logic [31:0] status;
    longint      signal;
    longint      fetch_cycle;
    int          guard = 0;
    int          pasid;
    void'($urandom(seed));
    setup_queues(7, 1);
    tb_set_latency(8, 6, 5);
    pasid = ring_pasid[0];

    first.queue = 0;
    small_sort(0, $urandom_range(1, 20), first.job, table_value);
    tb_write_error_range(pasid, slot_va(0, 0), 64);
    tb_latency_range(pasid, slot_va(0, 0), 64, -1, 500);
    submit(0, job_packet(PktSort, 0, first.job), 1, first.index);
    do begin
      reg_read(queue_reg(0, QwStatus), status);
      guard++;
    end while (status[15:8] == 0 && tb_host_read(pasid, first.job.completion, 8) == 1 &&
               guard < 200);
    hold_scheduler(1, 6, held);
    place_watched_sort(0, waiting);
    wait_fetched("the second SORT", fetch_cycle);

    wait_error_state(0, "after the failed header release");
    expect_waiting_outcome(waiting, CodeMemoryError, held, "queue 0", first.index);
    wait_signal(pasid, first.job.completion, signal);
    if (signal != 0 && signal != -CodeQueueError)
      fail($sformatf("first SORT of queue 0 recorded %0d, expected OK or QUEUE_ERROR", signal));
    expect_equal("queue 0: header of the packet whose release failed",
                 tb_host_read(pasid, slot_va(0, first.index), 2), header(PktSort, 0));
    expect_equal("queue 0: read index written back",
                 tb_host_read(pasid, rdidx_va[0], 4), first.index);
    expect_equal("queue 0: RD_INDEX of the model", tb_model_queue(0, 3), first.index);
    expect_all_ok(held);
    collect_log();
    expect_log_entry(0, CodeMemoryError, first.index, slot_va(0, 0));
    expect_no_more_log("after the failed header release");
    if (failures != 0) return;
    tb_latency_clear();
    drain();
  endtask
