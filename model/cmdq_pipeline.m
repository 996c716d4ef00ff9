-- =============================================================================
-- cmdq_pipeline.m : Cycle model of the opw_cmdq fetch pipeline
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  NumQueues:   2;
  NumSlots:    2;
  MaxPackets:  3;   -- packets on queue 0, queue 1 gets one
  FetchPool:   2;   -- fetches in flight in the read client
  WriteDepth:  2;   -- control writes awaiting their response
  ReleaseSize: 2;   -- release FIFO entries

type
  queue_t: 0..NumQueues-1;
  index_t: 0..MaxPackets;
  packet_t: 0..MaxPackets-1;
  count_t: 0..MaxPackets;
  held_t: -MaxPackets..MaxPackets;
  slot_t: 0..NumSlots-1;

  queue_state_t: enum { QueueDisabled, QueueActive, QueueError };
  buffer_state_t: enum { BufferEmpty, BufferHeld, BufferLaunching };
  write_kind_t: enum { WriteHeader, WriteReadIndex };
  job_state_t: enum { JobNone, JobRunning, JobRetiring, JobGone };
  qreg_op_t: enum { OpNone, OpAbort, OpDisable, OpEnable };
  qreg_phase_t: enum { RequestWaiting, RequestFirst, RequestHeld };
  retire_kind_t: enum { RetireNone, RetireOk, RetireSuspended, RetireError, RetireResume };

  -- one entry of the per-queue tables
  table_t: record
    state:        queue_state_t;
    write_index:  index_t;
    fetch_index:  index_t;
    read_index:   index_t;
    in_flight:    boolean;   -- fetch issued, response not back
    buffer:       buffer_state_t;
    barrier_bit:  boolean;   -- of the buffered packet
    backoff:      boolean;
    jobs:         count_t;
    held:         held_t;
    releases:     count_t;   -- header writes not yet acknowledged
    read_dirty:   boolean;
    read_writes:  0..WriteDepth;
    abort_note:   boolean;   -- abort_queue not yet sent
  end;

  doorbell_stage_t: record
    valid: boolean;
    queue: queue_t;
    value: index_t;
    ahead: boolean;   -- d - w > 0
    over:  boolean;   -- d - r > ring size
  end;

  pick_stage_t: record
    valid: boolean;
    queue: queue_t;
    index: index_t;
  end;

  write_entry_t: record
    kind:  write_kind_t;
    queue: queue_t;
    value: index_t;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  table: array [queue_t] of table_t;

  -- doorbell check, two stages
  door_read:  doorbell_stage_t;
  door_check: doorbell_stage_t;

  -- fetch arbiter, address stage and request register
  fetch_pick:    pick_stage_t;
  fetch_last:    queue_t;
  fetch_request: pick_stage_t;

  -- launch arbiter (RAM read) and launch register
  launch_pick:   pick_stage_t;
  launch_cancel: boolean;        -- picked in the cycle its queue was recalled
  launch_last:   queue_t;
  launch_output: pick_stage_t;
  launch_drop:   pick_stage_t;   -- recall reported to the queue table

  release_fifo:  array [0..ReleaseSize-1] of pick_stage_t;
  release_count: 0..ReleaseSize;

  -- read-index write between its context read and the write issue
  read_pending:  pick_stage_t;

  -- read client: fetches in flight, answered in order
  fetch_fifo:  array [0..FetchPool-1] of pick_stage_t;
  fetch_count: 0..FetchPool;

  -- write client: control writes in flight, answered in order
  write_fifo:  array [0..WriteDepth-1] of write_entry_t;
  write_count: 0..WriteDepth;

  -- inputs latched for the next cycle
  doorbell_in:  pick_stage_t;
  qreg_in:      qreg_op_t;
  qreg_phase:   qreg_phase_t;   -- waiting on the port, first held cycle, later held cycles
  qreg_queue:   queue_t;
  retire_in:    retire_kind_t;
  retire_queue: queue_t;
  retire_index: packet_t;
  backoff_in:   array [queue_t] of boolean;

  -- host memory and software
  header_valid: array [queue_t] of array [slot_t] of boolean;
  header_index: array [queue_t] of array [slot_t] of packet_t;
  mem_read:     array [queue_t] of index_t;
  soft_write:   array [queue_t] of index_t;
  written:      array [queue_t] of array [packet_t] of boolean;
  rung:         array [queue_t] of array [packet_t] of boolean;
  leaves:       0..1;   -- queue 0 is stopped once, by abort, disable or job error
  restarts:     0..1;

  -- scheduler
  sched_abort: array [queue_t] of boolean;
  job:         array [queue_t] of array [packet_t] of job_state_t;
  suspended:   boolean;   -- completion record of packet 0 of queue 0 says suspended
  resume_done: boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

function packet_limit(q: queue_t): index_t;
begin
  return (q = 0 ? MaxPackets : 1);
end;

function slot_of(i: index_t): slot_t;
begin
  return i % NumSlots;
end;

-- packet 1 of queue 0 carries the barrier bit
function has_barrier_bit(q: queue_t; i: index_t): boolean;
begin
  return q = 0 & i = 1;
end;

function running_jobs(q: queue_t): count_t;
var n: count_t;
begin
  n := 0;
  for i: packet_t do
    if job[q][i] = JobRunning | job[q][i] = JobRetiring then
      n := n + 1;
    end;
  end;
  return n;
end;

-- a disable waits for these, but is refused while jobs are in flight
function drained(entry: table_t): boolean;
begin
  return !entry.in_flight & entry.buffer != BufferLaunching
       & entry.releases = 0 & !entry.read_dirty & entry.read_writes = 0
       & !entry.abort_note;
end;

procedure clear_pick(var stage: pick_stage_t);
begin
  stage.valid := false;
  undefine stage.queue;
  undefine stage.index;
end;

procedure clear_door(var stage: doorbell_stage_t);
begin
  stage.valid := false;
  undefine stage.queue;
  undefine stage.value;
  undefine stage.ahead;
  undefine stage.over;
end;

-- Nothing in flight, so a queue may only stand still because of software
-- (a held barrier-bit packet, nothing rung) or the error state.
function settled(): boolean;
begin
  return !door_read.valid & !door_check.valid & !fetch_pick.valid
    & !fetch_request.valid & !launch_pick.valid & !launch_output.valid
    & !launch_drop.valid & release_count = 0 & fetch_count = 0 & write_count = 0
    & !read_pending.valid
    & !doorbell_in.valid & qreg_in = OpNone & retire_in = RetireNone
    & (forall q: queue_t do
         !backoff_in[q] & !table[q].backoff & !table[q].in_flight
         & !table[q].read_dirty & !table[q].abort_note
         & running_jobs(q) = 0
         & (forall i: packet_t do i >= soft_write[q] | (written[q][i] & rung[q][i]) end)
         & (soft_write[q] = packet_limit(q) | soft_write[q] - mem_read[q] >= NumSlots)
         & (table[q].state != QueueActive
            | (table[q].fetch_index = table[q].write_index
               & table[q].buffer = BufferEmpty)
            | (table[q].buffer = BufferHeld & table[q].barrier_bit
               & table[q].held > 0))
       end);
end;

-- The clock runs only while some stage, FIFO or table entry has work, so a
-- state with nothing enabled that has not settled is a deadlock.
function has_work(): boolean;
begin
  return door_read.valid | door_check.valid | fetch_pick.valid
    | fetch_request.valid | launch_pick.valid | launch_output.valid
    | launch_drop.valid | release_count > 0 | fetch_count > 0 | write_count > 0
    | read_pending.valid
    | doorbell_in.valid | qreg_in != OpNone | retire_in != RetireNone
    | (exists q: queue_t do
         backoff_in[q] | table[q].read_dirty | table[q].abort_note
         | (table[q].state = QueueActive & !table[q].in_flight
            & table[q].buffer = BufferEmpty & !table[q].backoff
            & table[q].fetch_index != table[q].write_index)
         | (table[q].state = QueueActive & table[q].buffer = BufferHeld
            & (!table[q].barrier_bit | (table[q].jobs = 0 & table[q].held <= 0)))
       end);
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate
begin
  for q: queue_t do
    table[q].state := QueueActive;
    table[q].write_index := 0;
    table[q].fetch_index := 0;
    table[q].read_index := 0;
    table[q].in_flight := false;
    table[q].buffer := BufferEmpty;
    table[q].barrier_bit := false;
    table[q].backoff := false;
    table[q].jobs := 0;
    table[q].held := 0;
    table[q].releases := 0;
    table[q].read_dirty := false;
    table[q].read_writes := 0;
    table[q].abort_note := false;
    for s: slot_t do
      header_valid[q][s] := false;
      undefine header_index[q][s];
    end;
    mem_read[q] := 0;
    soft_write[q] := 0;
    for i: packet_t do
      written[q][i] := false;
      rung[q][i] := false;
      job[q][i] := JobNone;
    end;
    sched_abort[q] := false;
    backoff_in[q] := false;
  end;
  clear_door(door_read);
  clear_door(door_check);
  clear_pick(fetch_pick);
  fetch_last := NumQueues - 1;
  launch_last := NumQueues - 1;
  clear_pick(fetch_request);
  clear_pick(launch_pick);
  launch_cancel := false;
  clear_pick(launch_output);
  clear_pick(launch_drop);
  for e: 0..ReleaseSize-1 do
    clear_pick(release_fifo[e]);
  end;
  release_count := 0;
  clear_pick(read_pending);
  for e: 0..FetchPool-1 do
    clear_pick(fetch_fifo[e]);
  end;
  fetch_count := 0;
  for e: 0..WriteDepth-1 do
    undefine write_fifo[e];
  end;
  write_count := 0;
  clear_pick(doorbell_in);
  qreg_in := OpNone;
  undefine qreg_phase;
  undefine qreg_queue;
  retire_in := RetireNone;
  undefine retire_queue;
  undefine retire_index;
  leaves := 0;
  restarts := 0;
  suspended := false;
  resume_done := false;
end;

-- =============================================================================
-- Software and environment
-- =============================================================================

-- Claims may run ahead of header writes and doorbells, so doorbells of two
-- producers arrive in either order.
ruleset q: queue_t do
  rule "software claims a slot"
    soft_write[q] < packet_limit(q) & soft_write[q] - mem_read[q] < NumSlots
  ==>
  begin
    soft_write[q] := soft_write[q] + 1;
  end;
end;

ruleset q: queue_t; i: packet_t do
  rule "software writes a packet"
    i < soft_write[q] & !written[q][i]
  ==>
  begin
    assert i < table[q].read_index + NumSlots "slot rewritten while still needed";
    header_valid[q][slot_of(i)] := true;
    header_index[q][slot_of(i)] := i;
    written[q][i] := true;
  end;

  rule "software rings the doorbell"
    written[q][i] & !rung[q][i] & !doorbell_in.valid
  ==>
  begin
    rung[q][i] := true;
    doorbell_in.valid := true;
    doorbell_in.queue := q;
    doorbell_in.index := i + 1;
  end;

  rule "job retires"
    job[q][i] = JobRunning & retire_in = RetireNone & !(q = 0 & i = 0 & suspended)
  ==>
  begin
    job[q][i] := JobRetiring;
    retire_in := RetireOk;
    retire_queue := q;
    retire_index := i;
  end;

  rule "job retires with an error"
    job[q][i] = JobRunning & retire_in = RetireNone & q = 0 & leaves = 0
    & !(i = 0 & suspended)
  ==>
  begin
    leaves := 1;
    job[q][i] := JobRetiring;
    retire_in := RetireError;
    retire_queue := q;
    retire_index := i;
  end;

  rule "job writes a suspended completion record"
    job[q][i] = JobRunning & q = 0 & i = 0 & !sched_abort[q] & !suspended
  ==>
  begin
    suspended := true;
  end;

  rule "job retires suspended"
    job[q][i] = JobRunning & retire_in = RetireNone & q = 0 & i = 0 & suspended
  ==>
  begin
    job[q][i] := JobRetiring;
    retire_in := RetireSuspended;
    retire_queue := q;
    retire_index := i;
  end;
end;

-- The RESUME runs in a queue outside the model. Software submits it as
-- soon as the suspended completion record is visible, which is before the
-- retire of the suspended job reaches the block.
rule "a RESUME of the held packet retires"
  suspended & !resume_done & retire_in = RetireNone
==>
begin
  retire_in := RetireResume;
  retire_queue := 0;
  undefine retire_index;
  resume_done := true;
end;

ruleset q: queue_t do
  rule "back-off expires"
    table[q].backoff & !backoff_in[q]
  ==>
  begin
    backoff_in[q] := true;
  end;

  rule "software aborts"
    q = 0 & leaves = 0 & qreg_in = OpNone & table[q].state = QueueActive
  ==>
  begin
    leaves := 1;
    qreg_in := OpAbort;
    qreg_phase := RequestWaiting;
    qreg_queue := q;
  end;

  rule "software disables an active queue"
    q = 0 & leaves = 0 & qreg_in = OpNone & table[q].state = QueueActive
  ==>
  begin
    leaves := 1;
    qreg_in := OpDisable;
    qreg_phase := RequestWaiting;
    qreg_queue := q;
  end;

  rule "software disables a queue in the error state"
    q = 0 & table[q].state = QueueError & qreg_in = OpNone & restarts = 0
  ==>
  begin
    qreg_in := OpDisable;
    qreg_phase := RequestWaiting;
    qreg_queue := q;
  end;

  -- software does not restart a queue while a RESUME of its packet runs
  rule "software enables"
    table[q].state = QueueDisabled & qreg_in = OpNone & (!suspended | resume_done)
  ==>
  begin
    restarts := 1;
    qreg_in := OpEnable;
    qreg_phase := RequestWaiting;
    qreg_queue := q;
  end;

  -- doorbells dropped in the error state are rung again after the restart
  rule "software rings again after a restart"
    table[q].state = QueueActive & restarts = 1 & !doorbell_in.valid
    & table[q].write_index < soft_write[q] & written[q][soft_write[q] - 1]
  ==>
  begin
    doorbell_in.valid := true;
    doorbell_in.queue := q;
    doorbell_in.index := soft_write[q];
  end;
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

-- memory:   the read client answers the oldest fetch
-- launch:   opw_sched takes the launch register
-- wack:     the write client returns the oldest response
-- log_full: the error log has no room, so a held abort waits
ruleset memory: boolean; launch: boolean; wack: boolean; log_full: boolean do
  rule "clock"
    has_work()
    & (memory -> fetch_count > 0) & (launch -> launch_output.valid)
    & (wack -> write_count > 0)
    & (log_full -> qreg_in = OpAbort & qreg_phase = RequestHeld
                   & table[qreg_queue].state = QueueActive)
  ==>
  var
    old: array [queue_t] of table_t;
    q: queue_t;
    k: queue_t;
    i: index_t;
    w: index_t;
    s: slot_t;
    picked: boolean;
    fetch_free: boolean;
    launch_free: boolean;
    head: pick_stage_t;
    entry: write_entry_t;
    header_ack: boolean;
    launch_taken: boolean;
    launch_queue: queue_t;
    door_busy: boolean;
    context_busy: boolean;
    qreg_accept: boolean;
    qreg_done: boolean;
    abort_apply: boolean;
    disable_apply: boolean;
    enable_apply: boolean;
    pending: array [queue_t] of boolean;
    fail: array [queue_t] of boolean;
    leave: array [queue_t] of boolean;
    recall: array [queue_t] of boolean;
    drop_event: pick_stage_t;
    stage_busy: pick_stage_t;
    output_busy: pick_stage_t;
  begin
    old := table;
    stage_busy := launch_pick;
    output_busy := launch_output;
    door_busy := door_read.valid | door_check.valid;

    -- held register request
    abort_apply := false;
    disable_apply := false;
    enable_apply := false;
    qreg_done := false;
    for k: queue_t do
      pending[k] := false;
    end;
    if qreg_in != OpNone & qreg_phase != RequestWaiting then
      q := qreg_queue;
      pending[q] := true;
      switch qreg_in
        case OpAbort:
          if old[q].state != QueueActive then
            qreg_done := true;
          elsif qreg_phase = RequestHeld & !log_full then
            abort_apply := true;
            qreg_done := true;
          end;
        case OpDisable:
          if old[q].state = QueueDisabled | old[q].jobs > 0 then
            qreg_done := true;
          elsif drained(old[q]) then
            disable_apply := true;
            qreg_done := true;
          end;
        case OpEnable:
          enable_apply := old[q].state = QueueDisabled;
          qreg_done := true;
      end;
    end;

    -- queues leaving the active state
    for k: queue_t do
      fail[k] := retire_in = RetireError & retire_queue = k;
      leave[k] := fail[k];
      if (abort_apply | disable_apply) & qreg_queue = k then
        leave[k] := true;
      end;
    end;

    -- A held CTRL write that can stop the queue recalls its packet from the
    -- launch stages from the first held cycle on, before an abort applies.
    for k: queue_t do
      recall[k] := fail[k] | (pending[k] & (qreg_in = OpAbort | qreg_in = OpDisable));
    end;

    -- the shared context copy serves the doorbell read stage, a doorbell or
    -- register request being taken, and only then a read-index write
    context_busy := door_read.valid;

    -- doorbell check stage: write index, stale and over-range rules
    if door_check.valid then
      q := door_check.queue;
      if old[q].state = QueueActive & door_check.ahead then
        if door_check.over then
          error "doorbell beyond the ring from a legal producer";
        end;
        assert door_check.value > old[q].write_index "write index moved backwards";
        table[q].write_index := door_check.value;
      end;
      clear_door(door_check);
    end;

    -- doorbell read stage, with the write index bypassed from the check stage
    if door_read.valid then
      q := door_read.queue;
      w := old[q].write_index;
      if table[q].write_index != old[q].write_index then
        w := table[q].write_index;
      end;
      door_check.valid := true;
      door_check.queue := q;
      door_check.value := door_read.value;
      door_check.ahead := door_read.value > w;
      door_check.over := door_read.value - old[q].read_index > NumSlots;
      clear_door(door_read);
    end;

    -- a register request is taken once the doorbell pipe is empty, and holds
    -- off new doorbells from the port until it is answered
    qreg_accept := qreg_in != OpNone & qreg_phase = RequestWaiting & !door_busy;
    context_busy := context_busy | qreg_accept | (doorbell_in.valid & qreg_in = OpNone);
    if doorbell_in.valid & qreg_in = OpNone then
      door_read.valid := true;
      door_read.queue := doorbell_in.queue;
      door_read.value := doorbell_in.index;
      undefine door_read.ahead;
      undefine door_read.over;
      clear_pick(doorbell_in);
    end;

    -- fetch request register to the read client
    fetch_free := !fetch_request.valid;
    if fetch_request.valid & fetch_count < FetchPool then
      fetch_fifo[fetch_count] := fetch_request;
      fetch_count := fetch_count + 1;
      clear_pick(fetch_request);
      fetch_free := true;
    end;

    -- address stage
    if fetch_pick.valid then
      fetch_request := fetch_pick;
      clear_pick(fetch_pick);
    elsif fetch_free then
      -- fetch arbiter, one issue every other cycle at most
      picked := false;
      for n: 1..NumQueues do
        k := (fetch_last + n) % NumQueues;
        if !picked & old[k].state = QueueActive & !old[k].in_flight
           & old[k].buffer = BufferEmpty & !old[k].backoff & !pending[k]
           & old[k].fetch_index != old[k].write_index then
          picked := true;
          fetch_pick.valid := true;
          fetch_pick.queue := k;
          fetch_pick.index := old[k].fetch_index;
          table[k].in_flight := true;
          fetch_last := k;
        end;
      end;
    end;

    -- fetch response
    if memory then
      head := fetch_fifo[0];
      for e: 0..FetchPool-2 do
        fetch_fifo[e] := fetch_fifo[e + 1];
      end;
      clear_pick(fetch_fifo[FetchPool - 1]);
      fetch_count := fetch_count - 1;
      q := head.queue;
      s := slot_of(head.index);
      if !old[q].in_flight then
        error "fetch response with no fetch in flight";
      end;
      table[q].in_flight := false;
      if old[q].state != QueueActive then
      elsif !header_valid[q][s] then
        table[q].backoff := true;
      else
        assert header_index[q][s] = old[q].fetch_index "stale valid header";
        assert head.index = old[q].fetch_index "fetch response for an old index";
        table[q].buffer := BufferHeld;
        table[q].barrier_bit := has_barrier_bit(q, head.index);
      end;
    end;

    for k: queue_t do
      if backoff_in[k] then
        table[k].backoff := false;
        backoff_in[k] := false;
      end;
    end;

    -- launch register to opw_sched, recalled unless taken in this cycle
    launch_taken := false;
    launch_free := !launch_output.valid;
    drop_event := launch_drop;
    clear_pick(launch_drop);
    if launch then
      launch_taken := true;
      launch_queue := launch_output.queue;
      q := launch_output.queue;
      i := launch_output.index;
      assert old[q].state = QueueActive "launch from a queue that is not active";
      assert !sched_abort[q] "launch after abort_queue";
      assert i = old[q].fetch_index "launch out of order";
      assert job[q][i] = JobNone "packet executed twice";
      if has_barrier_bit(q, i) then
        for k: packet_t do
          if k < i then
            assert job[q][k] = JobGone "barrier bit passed a running job";
          end;
        end;
        assert !suspended | resume_done "barrier bit passed a held packet";
      end;
      job[q][i] := JobRunning;
      table[q].buffer := BufferEmpty;
      table[q].barrier_bit := false;
      table[q].fetch_index := old[q].fetch_index + 1;
      table[q].releases := old[q].releases + 1;
      if release_count = ReleaseSize then
        error "release FIFO overflow";
      end;
      release_fifo[release_count] := launch_output;
      release_count := release_count + 1;
      clear_pick(launch_output);
      launch_free := true;
    elsif launch_output.valid & recall[launch_output.queue] then
      -- The register empties in the next cycle, so it is not free for a
      -- pick in this one.
      launch_drop.valid := true;
      launch_drop.queue := launch_output.queue;
      clear_pick(launch_output);
    end;

    -- launch RAM read stage
    if launch_pick.valid then
      if launch_cancel then
        -- The queue left in the cycle of the pick and emptied its entry then,
        -- so the cancel is not reported.
        assert old[launch_pick.queue].state != QueueActive "cancelled pick of an active queue";
        assert old[launch_pick.queue].buffer != BufferLaunching "cancelled pick still launching";
      elsif recall[launch_pick.queue] then
        assert !launch_drop.valid "two recalls in one cycle";
        launch_drop.valid := true;
        launch_drop.queue := launch_pick.queue;
      else
        assert !launch_output.valid "launch register overwritten";
        launch_output.valid := true;
        launch_output.queue := launch_pick.queue;
        launch_output.index := old[launch_pick.queue].fetch_index;
      end;
      clear_pick(launch_pick);
      launch_cancel := false;
    elsif launch_free & release_count + (launch_output.valid ? 1 : 0) < ReleaseSize then
      -- launch arbiter, holding back while the release FIFO could overflow
      picked := false;
      for n: 1..NumQueues do
        k := (launch_last + n) % NumQueues;
        if !picked & old[k].state = QueueActive & old[k].buffer = BufferHeld & !pending[k]
           & (!old[k].barrier_bit | (old[k].jobs = 0 & old[k].held <= 0)) then
          picked := true;
          -- The held request keeps stop writes away from the pick, and the
          -- data stage cancels a packet picked as its queue fails.
          if recall[k] then
            assert leave[k] "recalled pick of a queue that stays active";
          end;
          launch_pick.valid := true;
          launch_pick.queue := k;
          launch_cancel := recall[k];
          table[k].buffer := BufferLaunching;
          launch_last := k;
        end;
      end;
    end;

    -- write client response
    header_ack := false;
    if wack then
      entry := write_fifo[0];
      for e: 0..WriteDepth-2 do
        write_fifo[e] := write_fifo[e + 1];
      end;
      undefine write_fifo[WriteDepth - 1];
      write_count := write_count - 1;
      q := entry.queue;
      if entry.kind = WriteHeader then
        s := slot_of(entry.value);
        assert header_valid[q][s] & header_index[q][s] = entry.value
          "release hit a reused slot";
        header_valid[q][s] := false;
        undefine header_index[q][s];
        assert entry.value = old[q].read_index "header acknowledged out of order";
        table[q].read_index := old[q].read_index + 1;
        header_ack := true;
        table[q].releases := table[q].releases - 1;
        table[q].read_dirty := true;
      else
        assert entry.value >= mem_read[q] "read index moved backwards in memory";
        mem_read[q] := entry.value;
        table[q].read_writes := table[q].read_writes - 1;
      end;
    end;

    -- release: header writes first, then read-index writes, which read the
    -- context one cycle ahead of their issue and hold off header writes then
    if read_pending.valid then
      assert write_count < WriteDepth "read-index write without room";
      write_fifo[write_count].kind := WriteReadIndex;
      write_fifo[write_count].queue := read_pending.queue;
      write_fifo[write_count].value := read_pending.index;
      write_count := write_count + 1;
      clear_pick(read_pending);
    elsif write_count < WriteDepth then
      if release_count > 0 then
        write_fifo[write_count].kind := WriteHeader;
        write_fifo[write_count].queue := release_fifo[0].queue;
        write_fifo[write_count].value := release_fifo[0].index;
        write_count := write_count + 1;
        for e: 0..ReleaseSize-2 do
          release_fifo[e] := release_fifo[e + 1];
        end;
        clear_pick(release_fifo[ReleaseSize - 1]);
        release_count := release_count - 1;
      elsif !context_busy then
        picked := false;
        for k: queue_t do
          if !picked & old[k].read_dirty then
            picked := true;
            read_pending.valid := true;
            read_pending.queue := k;
            read_pending.index := old[k].read_index;
            table[k].read_writes := table[k].read_writes + 1;
            -- an acknowledgement in the same cycle sets the bit again
            if !(header_ack & entry.queue = k) then
              table[k].read_dirty := false;
            end;
          end;
        end;
      end;
    end;

    -- retire
    if retire_in != RetireNone then
      q := retire_queue;
      if retire_in = RetireResume then
        table[0].held := table[0].held - 1;
      else
        if table[q].jobs = 0 then
          error "retire with no job in flight";
        end;
        table[q].jobs := table[q].jobs - 1;
        job[q][retire_index] := JobGone;
        if retire_in = RetireSuspended then
          table[q].held := table[q].held + 1;
        end;
      end;
      retire_in := RetireNone;
      undefine retire_queue;
      undefine retire_index;
    end;
    if launch_taken then
      table[launch_queue].jobs := table[launch_queue].jobs + 1;
    end;

    -- abort_queue to opw_sched, never ahead of a launch of the same queue
    for k: queue_t do
      if old[k].abort_note & old[k].buffer != BufferLaunching
         & !(stage_busy.valid & stage_busy.queue = k)
         & !(output_busy.valid & output_busy.queue = k) then
        table[k].abort_note := false;
        sched_abort[k] := true;
      end;
    end;

    -- recall reported by the launch stage
    if drop_event.valid then
      q := drop_event.queue;
      assert old[q].buffer != BufferHeld "recall of a held packet";
      assert !(launch_taken & launch_queue = q) "recall and launch of one queue";
      if old[q].buffer = BufferLaunching then
        if old[q].state = QueueActive then
          table[q].buffer := BufferHeld;
        else
          table[q].buffer := BufferEmpty;
          table[q].barrier_bit := false;
        end;
      end;
    end;

    -- A queue that leaves empties its buffer entry, whether held, picked in
    -- this cycle, launching or just returned by a fetch. A packet taken by
    -- opw_sched in this cycle has launched and empties it anyway.
    for k: queue_t do
      if leave[k] then
        table[k].buffer := BufferEmpty;
        table[k].barrier_bit := false;
      end;
      if fail[k] & old[k].state = QueueActive then
        table[k].state := QueueError;
        table[k].abort_note := true;
      end;
    end;

    -- queue context writes
    if abort_apply then
      table[qreg_queue].state := QueueError;
      table[qreg_queue].abort_note := true;
    end;
    if disable_apply then
      table[qreg_queue].state := QueueDisabled;
    end;
    if enable_apply then
      q := qreg_queue;
      table[q].state := QueueActive;
      table[q].write_index := old[q].read_index;
      table[q].fetch_index := old[q].read_index;
      table[q].backoff := false;
      table[q].held := 0;
      sched_abort[q] := false;
    end;

    -- request register
    if qreg_done then
      qreg_in := OpNone;
      undefine qreg_phase;
      undefine qreg_queue;
    elsif qreg_accept then
      qreg_phase := RequestFirst;
    elsif qreg_in != OpNone & qreg_phase = RequestFirst then
      qreg_phase := RequestHeld;
    end;

    for k: queue_t do
      if old[k].state != QueueActive then
        assert table[k].jobs <= old[k].jobs "jobs in flight rose in a queue that is not active";
      end;
    end;
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "jobs in flight counted"
  forall q: queue_t do table[q].jobs = running_jobs(q) end;

invariant "no packet of a queue that is not active in the launch stages"
  forall q: queue_t do
    table[q].state != QueueActive ->
      (!(launch_pick.valid & launch_pick.queue = q & !launch_cancel)
       & !(launch_output.valid & launch_output.queue = q)
       & table[q].buffer = BufferEmpty)
  end;

invariant "a cancelled pick is of a queue that is not active"
  launch_cancel -> launch_pick.valid & table[launch_pick.queue].state != QueueActive;

invariant "fetch index within the doorbell window"
  forall q: queue_t do
    table[q].state = QueueActive ->
      (table[q].read_index <= table[q].fetch_index
       & table[q].fetch_index <= table[q].write_index)
  end;

invariant "held below zero only while the held job still retires"
  forall q: queue_t do table[q].held < 0 -> table[q].jobs > 0 | retire_in != RetireNone end;

invariant "no stale valid header behind the read index"
  forall q: queue_t do
    forall s: slot_t do
      header_valid[q][s] -> header_index[q][s] >= table[q].read_index
    end
  end;

rule "settled"
  settled()
==>
begin
end;
