-- =============================================================================
-- queue_protocol.m : Queue protocol messages between host and block
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  NumQueues:    2;
  NumSlots:     2;
  NumProducers: 2;
  MaxPackets:   3;   -- packets on queue 0, so its ring wraps once
  MaxBarrierQueue: 1;  -- packets on queue 1

type
  queue_t:    0..NumQueues-1;
  producer_t: 0..NumProducers-1;
  index_t:    0..MaxPackets;
  packet_t:   0..MaxPackets-1;
  count_t:    0..MaxPackets;
  held_t:     -MaxPackets..MaxPackets;

  -- queue 0 carries commands, queue 1 carries barriers and resumes
  kind_t: enum { KindCmd, KindCmdBarrier, KindBarrier, KindResume };

  signal_t: enum { SigPending, SigOk, SigSuspended, SigError };

  outcome_t: enum { OutOk, OutSuspended, OutError };

  slot_rec_t: record
    header_valid: boolean;
    header_index: index_t;
    body_index:   index_t;
    kind:         kind_t;
    target:       packet_t;
  end;

  producer_state_t: enum { ProdIdle, ProdClaimed, ProdBody, ProdHeader };

  producer_rec_t: record
    state:  producer_state_t;
    queue:  queue_t;
    index:  packet_t;
    kind:   kind_t;
    target: packet_t;
  end;

  fetch_state_t: enum { FetchIdle, FetchRequest, FetchBackoff };

  fetch_rec_t: record
    state: fetch_state_t;
  end;

  buffer_rec_t: record
    valid:  boolean;
    index:  packet_t;
    kind:   kind_t;
    target: packet_t;
  end;

  message_state_t: enum { MsgNone, MsgRequest, MsgResponse };

  job_state_t: enum { JobNone, JobRunning, JobRetiring, JobGone };

  job_rec_t: record
    state:   job_state_t;
    outcome: outcome_t;
  end;

  queue_state_t: enum { QueueActive, QueueError };

-- =============================================================================
-- State
-- =============================================================================

var
  -- host memory
  soft_write:  array [queue_t] of index_t;
  mem_read:    array [queue_t] of index_t;
  slot:        array [queue_t] of array [0..NumSlots-1] of slot_rec_t;
  signal:      array [queue_t] of array [packet_t] of signal_t;
  resumed:     array [packet_t] of boolean;
  barrier_rec: array [queue_t] of array [packet_t] of boolean;
  aborts:      0..1;

  producer: array [producer_t] of producer_rec_t;
  doorbell: array [queue_t] of array [1..MaxPackets] of boolean;

  -- block
  state:          array [queue_t] of queue_state_t;
  write_index:    array [queue_t] of index_t;
  fetch_index:    array [queue_t] of index_t;
  read_index:     array [queue_t] of index_t;
  fetch:          array [queue_t] of fetch_rec_t;
  buffer:         array [queue_t] of buffer_rec_t;
  jobs:           array [queue_t] of count_t;
  held:           array [queue_t] of held_t;
  release_next:   array [queue_t] of index_t;
  header_write:   array [queue_t] of message_state_t;
  header_index:   array [queue_t] of packet_t;
  read_dirty:     array [queue_t] of boolean;
  read_write:     array [queue_t] of message_state_t;
  read_value:     array [queue_t] of index_t;
  barrier_wait:   array [queue_t] of boolean;
  barrier_index:  array [queue_t] of packet_t;
  signal_read:    array [queue_t] of message_state_t;
  barrier_done:   array [queue_t] of message_state_t;
  abort_message:  array [queue_t] of boolean;

  -- scheduler
  sched_abort: array [queue_t] of boolean;
  job:         array [queue_t] of array [packet_t] of job_rec_t;
  job_kind:    array [queue_t] of array [packet_t] of kind_t;
  job_target:  array [queue_t] of array [packet_t] of packet_t;

  -- observers for the ordering checks
  open_packet:     array [queue_t] of array [packet_t] of boolean;
  resume_finished: array [packet_t] of boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

function packet_limit(q: queue_t): index_t;
begin
  return (q = 0 ? MaxPackets : MaxBarrierQueue);
end;

function slot_of(index: index_t): 0..NumSlots-1;
begin
  return index % NumSlots;
end;

-- Barriers on queue 1 wait on the completion signal of packet 0 of queue 0.
function barrier_signal(): signal_t;
begin
  return signal[0][0];
end;

procedure end_barrier(q: queue_t);
begin
  barrier_done[q] := MsgRequest;
end;

procedure enter_error(q: queue_t);
begin
  state[q] := QueueError;
  abort_message[q] := true;
  if buffer[q].valid & !barrier_wait[q] then
    buffer[q].valid := false;
    undefine buffer[q].index;
    undefine buffer[q].kind;
    undefine buffer[q].target;
  end;
end;

-- Nothing left in flight anywhere, so the only reason a queue can stand
-- still is something software did (a held packet, a barrier on a signal that
-- will not change) or the error state.
function settled(): boolean;
begin
  return (forall p: producer_t do producer[p].state = ProdIdle end)
    & (forall q: queue_t do
         (forall v: 1..MaxPackets do !doorbell[q][v] end)
         & (fetch[q].state = FetchIdle)
         & header_write[q] = MsgNone & read_write[q] = MsgNone & !read_dirty[q]
         & release_next[q] = fetch_index[q]
         & signal_read[q] = MsgNone & barrier_done[q] = MsgNone
         & !abort_message[q]
         & (forall i: packet_t do job[q][i].state != JobRunning
                                  & job[q][i].state != JobRetiring end)
         & (state[q] = QueueError
            | (fetch_index[q] = write_index[q] & !buffer[q].valid)
            | (buffer[q].valid & buffer[q].kind = KindCmdBarrier & held[q] > 0)
            | (barrier_wait[q] & barrier_signal() != SigOk
                               & barrier_signal() != SigError))
       end);
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate
begin
  aborts := 0;
  for q: queue_t do
    soft_write[q] := 0;
    mem_read[q] := 0;
    for s: 0..NumSlots-1 do
      slot[q][s].header_valid := false;
      undefine slot[q][s].header_index;
      undefine slot[q][s].body_index;
      undefine slot[q][s].kind;
      undefine slot[q][s].target;
    end;
    for i: packet_t do
      signal[q][i] := SigPending;
      barrier_rec[q][i] := false;
      job[q][i].state := JobNone;
      undefine job[q][i].outcome;
      undefine job_kind[q][i];
      undefine job_target[q][i];
      open_packet[q][i] := false;
    end;
    for v: 1..MaxPackets do
      doorbell[q][v] := false;
    end;
    state[q] := QueueActive;
    write_index[q] := 0;
    fetch_index[q] := 0;
    read_index[q] := 0;
    fetch[q].state := FetchIdle;
    buffer[q].valid := false;
    undefine buffer[q].index;
    undefine buffer[q].kind;
    undefine buffer[q].target;
    jobs[q] := 0;
    held[q] := 0;
    release_next[q] := 0;
    header_write[q] := MsgNone;
    undefine header_index[q];
    read_dirty[q] := false;
    read_write[q] := MsgNone;
    undefine read_value[q];
    barrier_wait[q] := false;
    undefine barrier_index[q];
    signal_read[q] := MsgNone;
    barrier_done[q] := MsgNone;
    abort_message[q] := false;
    sched_abort[q] := false;
  end;
  for i: packet_t do
    resumed[i] := false;
    resume_finished[i] := false;
  end;
  for p: producer_t do
    producer[p].state := ProdIdle;
    undefine producer[p].queue;
    undefine producer[p].index;
    undefine producer[p].kind;
    undefine producer[p].target;
  end;
end;

-- =============================================================================
-- Host producers
-- =============================================================================

-- Queue 0 runs a fixed script (packet 1 carries the barrier bit). Queue 1
-- takes a barrier on packet 0 of queue 0, or the RESUME of that packet once
-- software has seen it suspended.
ruleset p: producer_t; q: queue_t; k: kind_t do
  rule "producer claims a slot"
    producer[p].state = ProdIdle
    & soft_write[q] < packet_limit(q)
    & soft_write[q] - mem_read[q] < NumSlots
    & ((q = 0 & k = (soft_write[q] = 1 ? KindCmdBarrier : KindCmd))
       | (q = 1 & k = KindBarrier)
       | (q = 1 & k = KindResume & signal[0][0] = SigSuspended & !resumed[0]))
  ==>
  var t: packet_t;
  begin
    t := 0;
    producer[p].state := ProdClaimed;
    producer[p].queue := q;
    producer[p].index := soft_write[q];
    producer[p].kind := k;
    producer[p].target := t;
    soft_write[q] := soft_write[q] + 1;
    if k = KindResume then
      resumed[t] := true;
    end;
  end;
end;

ruleset p: producer_t do
  rule "producer writes the body"
    producer[p].state = ProdClaimed
  ==>
  var q: queue_t; i: packet_t;
  begin
    q := producer[p].queue;
    i := producer[p].index;
    -- the previous packet of this slot must be released already
    assert i < read_index[q] + NumSlots "slot rewritten while the block still needs it";
    slot[q][slot_of(i)].body_index := i;
    slot[q][slot_of(i)].kind := producer[p].kind;
    slot[q][slot_of(i)].target := producer[p].target;
    producer[p].state := ProdBody;
  end;

  rule "producer writes the header"
    producer[p].state = ProdBody
  ==>
  var q: queue_t; i: packet_t;
  begin
    q := producer[p].queue;
    i := producer[p].index;
    slot[q][slot_of(i)].header_valid := true;
    slot[q][slot_of(i)].header_index := i;
    producer[p].state := ProdHeader;
  end;

  rule "producer rings the doorbell"
    producer[p].state = ProdHeader
  ==>
  begin
    doorbell[producer[p].queue][producer[p].index + 1] := true;
    producer[p].state := ProdIdle;
    undefine producer[p].queue;
    undefine producer[p].index;
    undefine producer[p].kind;
    undefine producer[p].target;
  end;
end;

ruleset q: queue_t do
  rule "software aborts a queue"
    aborts = 0 & state[q] = QueueActive
  ==>
  begin
    aborts := 1;
    enter_error(q);
  end;
end;

-- =============================================================================
-- Block: doorbells and fetch
-- =============================================================================

ruleset q: queue_t; v: 1..MaxPackets do
  rule "doorbell arrives"
    doorbell[q][v]
  ==>
  begin
    doorbell[q][v] := false;
    if state[q] = QueueActive & v > write_index[q] then
      if v - read_index[q] > NumSlots then
        error "doorbell beyond the ring from a legal producer";
      end;
      write_index[q] := v;
    end;
  end;
end;

ruleset q: queue_t do
  rule "block issues a fetch"
    state[q] = QueueActive & fetch[q].state = FetchIdle & !buffer[q].valid
    & !barrier_wait[q] & fetch_index[q] < write_index[q]
  ==>
  begin
    fetch[q].state := FetchRequest;
  end;

  -- The 64-byte slot is read in one single-copy atomic beat and the block
  -- acts on it in the same step. An abort can still land between request
  -- and answer.
  rule "block takes a fetch response"
    fetch[q].state = FetchRequest
  ==>
  var s: 0..NumSlots-1;
  begin
    s := slot_of(fetch_index[q]);
    if state[q] = QueueError then
      fetch[q].state := FetchIdle;
    elsif !slot[q][s].header_valid then
      fetch[q].state := FetchBackoff;
    else
      assert slot[q][s].header_index = fetch_index[q] "stale valid header";
      assert slot[q][s].body_index = fetch_index[q] "header seen before its body";
      if buffer[q].valid then
        error "fetch response while the packet buffer is full";
      end;
      buffer[q].valid := true;
      buffer[q].index := fetch_index[q];
      buffer[q].kind := slot[q][s].kind;
      buffer[q].target := slot[q][s].target;
      fetch[q].state := FetchIdle;
    end;
  end;

  rule "back-off expires"
    fetch[q].state = FetchBackoff
  ==>
  begin
    fetch[q].state := FetchIdle;
  end;

-- =============================================================================
-- Block: launch
-- =============================================================================

  rule "block launches"
    state[q] = QueueActive & buffer[q].valid & !barrier_wait[q]
    & (buffer[q].kind != KindCmdBarrier | (jobs[q] = 0 & held[q] = 0))
  ==>
  var i: packet_t;
  begin
    i := buffer[q].index;
    assert i = fetch_index[q] "launch out of order";
    assert job[q][i].state = JobNone & !barrier_rec[q][i] "packet executed twice";
    if buffer[q].kind = KindCmdBarrier then
      for k: packet_t do
        if k < i then
          assert !open_packet[q][k] "barrier bit passed an open packet";
        end;
      end;
    end;

    if buffer[q].kind = KindBarrier then
      barrier_wait[q] := true;
      barrier_index[q] := i;
    else
      job[q][i].state := JobRunning;
      job_kind[q][i] := buffer[q].kind;
      job_target[q][i] := buffer[q].target;
      jobs[q] := jobs[q] + 1;
      open_packet[q][i] := true;
      buffer[q].valid := false;
      undefine buffer[q].index;
      undefine buffer[q].kind;
      undefine buffer[q].target;
    end;
    fetch_index[q] := fetch_index[q] + 1;
  end;

-- =============================================================================
-- Block: header release and read-index write-back
-- =============================================================================

  rule "block releases a header"
    header_write[q] = MsgNone & release_next[q] < fetch_index[q]
  ==>
  begin
    header_write[q] := MsgRequest;
    header_index[q] := release_next[q];
    release_next[q] := release_next[q] + 1;
  end;

  rule "memory takes the header write"
    header_write[q] = MsgRequest
  ==>
  var s: 0..NumSlots-1;
  begin
    s := slot_of(header_index[q]);
    assert slot[q][s].header_valid & slot[q][s].header_index = header_index[q]
      "release hit a slot that software already reused";
    slot[q][s].header_valid := false;
    undefine slot[q][s].header_index;
    header_write[q] := MsgResponse;
  end;

  rule "block takes the header acknowledgement"
    header_write[q] = MsgResponse
  ==>
  begin
    if header_index[q] != read_index[q] then
      error "header acknowledgement out of order";
    end;
    read_index[q] := read_index[q] + 1;
    read_dirty[q] := true;
    header_write[q] := MsgNone;
    undefine header_index[q];
  end;

  rule "block writes the read index"
    read_dirty[q] & read_write[q] = MsgNone
  ==>
  begin
    read_dirty[q] := false;
    read_write[q] := MsgRequest;
    read_value[q] := read_index[q];
  end;

  -- the acknowledgement is folded in, because nothing waits on it
  rule "memory takes the read index"
    read_write[q] = MsgRequest
  ==>
  begin
    if read_value[q] < mem_read[q] then
      error "read index moved backwards";
    end;
    mem_read[q] := read_value[q];
    read_write[q] := MsgNone;
    undefine read_value[q];
  end;

-- =============================================================================
-- Block: barrier packets
-- =============================================================================

  rule "block reads a barrier signal"
    state[q] = QueueActive & barrier_wait[q] & signal_read[q] = MsgNone
    & barrier_done[q] = MsgNone
  ==>
  begin
    signal_read[q] := MsgRequest;
  end;

  rule "block takes a signal value"
    signal_read[q] = MsgRequest
  ==>
  begin
    if !barrier_wait[q] then
      error "signal value with no barrier waiting";
    end;
    if state[q] = QueueActive then
      if barrier_signal() = SigOk then
        end_barrier(q);
      elsif barrier_signal() = SigError then
        enter_error(q);
        end_barrier(q);
      end;
    end;
    signal_read[q] := MsgNone;
  end;

  -- a barrier of an aborted queue is ended once its signal read is back
  rule "block ends a barrier of a failed queue"
    state[q] = QueueError & barrier_wait[q] & signal_read[q] = MsgNone
    & barrier_done[q] = MsgNone
  ==>
  begin
    end_barrier(q);
  end;

  rule "block writes the barrier completion"
    barrier_done[q] = MsgRequest
  ==>
  begin
    if !barrier_wait[q] then
      error "barrier acknowledgement with no barrier";
    end;
    barrier_rec[q][barrier_index[q]] := true;
    barrier_wait[q] := false;
    undefine barrier_index[q];
    barrier_done[q] := MsgNone;
    buffer[q].valid := false;
    undefine buffer[q].index;
    undefine buffer[q].kind;
    undefine buffer[q].target;
  end;

-- =============================================================================
-- Scheduler
-- =============================================================================

  rule "scheduler takes an abort"
    abort_message[q]
  ==>
  begin
    abort_message[q] := false;
    sched_abort[q] := true;
  end;
end;

ruleset q: queue_t; i: packet_t; o: outcome_t do
  rule "job completes"
    job[q][i].state = JobRunning
    & (!sched_abort[q] | o = OutError)
    & (o != OutSuspended | (q = 0 & i = 0))
  ==>
  var s: signal_t;
  begin
    switch o
      case OutOk:        s := SigOk;
      case OutSuspended: s := SigSuspended;
      else               s := SigError;
    end;
    if job_kind[q][i] = KindResume then
      signal[0][job_target[q][i]] := s;
    else
      signal[q][i] := s;
    end;
    job[q][i].state := JobRetiring;
    job[q][i].outcome := o;
  end;
end;

ruleset q: queue_t; i: packet_t do
  rule "block takes a retire"
    job[q][i].state = JobRetiring
  ==>
  var t: packet_t;
  begin
    if jobs[q] = 0 then
      error "retire with no job in flight";
    end;
    jobs[q] := jobs[q] - 1;
    if job_kind[q][i] = KindResume then
      -- The suspended job's completion record is visible before its retire
      -- arrives, so this RESUME can retire first and HELD dips below zero.
      t := job_target[q][i];
      held[0] := held[0] - 1;
      open_packet[0][t] := false;
      resume_finished[t] := true;
      open_packet[q][i] := false;
    elsif job[q][i].outcome = OutSuspended then
      held[q] := held[q] + 1;
      if q = 0 & resume_finished[i] then
        open_packet[q][i] := false;
      end;
    else
      open_packet[q][i] := false;
    end;
    job[q][i].state := JobGone;
    undefine job[q][i].outcome;
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

rule "settled"
  settled()
==>
begin
end;

invariant "held counts the suspended packets"
  forall q: queue_t do
    held[q] = (open_packet[q][0] & job[q][0].state = JobGone ? 1 : 0)
            + (open_packet[q][1] & job[q][1].state = JobGone ? 1 : 0)
            + (open_packet[q][2] & job[q][2].state = JobGone ? 1 : 0)
            - (q = 0 & resume_finished[0] & job[0][0].state != JobGone ? 1 : 0)
            - (q = 0 & resume_finished[1] & job[0][1].state != JobGone ? 1 : 0)
            - (q = 0 & resume_finished[2] & job[0][2].state != JobGone ? 1 : 0)
  end;

invariant "held below zero only while the resumed job still retires"
  forall q: queue_t do held[q] < 0 -> jobs[q] > 0 end;

invariant "no stale valid header behind the read index"
  forall q: queue_t do
    forall s: 0..NumSlots-1 do
      slot[q][s].header_valid -> slot[q][s].header_index >= read_index[q]
    end
  end;

invariant "read index never passes the fetch index"
  forall q: queue_t do read_index[q] <= fetch_index[q] end;

invariant "jobs in flight counted"
  forall q: queue_t do
    jobs[q] = (job[q][0].state = JobRunning | job[q][0].state = JobRetiring ? 1 : 0)
            + (job[q][1].state = JobRunning | job[q][1].state = JobRetiring ? 1 : 0)
            + (job[q][2].state = JobRunning | job[q][2].state = JobRetiring ? 1 : 0)
  end;
