.. =============================================================================
.. model_checking.rst : Murphi models of the queue protocol
.. =============================================================================

########################
Opuwo-DBA Model Checking
########################

1. Models
=========

Two Murphi models check the command-queue protocol before and alongside
opw_cmdq. model/queue_protocol.m describes the messages between host software,
host memory, opw_cmdq and opw_sched, and treats every message that a state
does not expect as an error. model/cmdq_pipeline.m describes the opw_cmdq
fetch pipeline cycle by cycle, with its per-queue tables and only the stalls
and bypasses that the RTL has. Both are checked with rumur, whose generated C
is compiled with ``-O2 -mcx16``. Fields that are idle are left undefined, so
states that differ only in stale values are merged.

The models are run with ``make model``. The target builds each verifier and
runs it with a limit of 5 minutes, and it fails on an error, a violated
invariant, a deadlock or a time-out.

2. Queue protocol model
=======================

2.1 Scope
---------

The model has two queues with rings of two slots and two producers that may
use either queue. Queue 0 carries three command packets, so its ring wraps
once, and packet 1 has the barrier bit. Queue 1 carries one packet, which is
either a BARRIER_AND on the signal of packet 0 of queue 0 or the RESUME of that
packet once software has read SUSPENDED from its completion record. Packet 0
of queue 0 may complete with OK, SUSPENDED or an error, and any other job with
OK or an error. Software may abort one queue once, at any time.

A producer claims a slot by advancing the shared write index, writes the body,
writes the header and rings the doorbell, each as its own step, so doorbells
of the two producers arrive in either order. The block fetches a slot in one
atomic step, backs off on INVALID, launches in order, releases the header,
advances the read index on the acknowledgement and writes the index back.
Barrier packets poll their signal and write their completion record. A retire
reaches the block after the job's completion record is visible to software.

2.2 Properties
--------------

The invariants and assertions of the model are listed below.

=========================================  ===================================================
Property                                   Check
=========================================  ===================================================
Ownership at fetch                         A slot taken as valid holds the header and body of
                                           the packet index being fetched
Slot reuse                                 Software writes a slot only after the block has
                                           released the previous packet of that slot
Release target                             A header release finds the header of its own packet
No double execution                        No packet launches twice or runs as a barrier twice
Launch order                               Each queue launches in packet-index order
Barrier bit                                A barrier-bit packet launches only when every
                                           earlier packet of its queue has finished, including
                                           a suspended one that has not been resumed
Read index                                 Never passes the fetch index, never moves backwards
                                           in memory, and no valid header lies below it
HELD                                       Equals the suspended, unresumed packets of the
                                           queue, less those resumed ahead of their own retire
Unexpected messages                        Retire with no job, acknowledgement with nothing
                                           outstanding, doorbell beyond the ring
Deadlock                                   Every state with no enabled rule has nothing in
                                           flight and is held only by software
=========================================  ===================================================

2.3 Left out
------------

The model leaves out BARRIER_OR, signals 1 to 4, malformed packets, error
responses, disable and enable, and more than one RESUME. Packets are commands
on queue 0 and a barrier or RESUME on queue 1. The memory's answer to a fetch,
a header write or a signal read is taken by the block in the same step as the
read, which keeps the abort between request and answer but not a delay after
it. The deadlock check finds states where nothing can happen. Livelock, such as
a fetch that sees INVALID forever, is not checked, because the liveness pass
of rumur did not finish within the limit at this size.

3. Pipeline model
=================

3.1 Scope
---------

The model has two queues with rings of two slots. Queue 0 carries three
packets, the second with the barrier bit, and queue 1 carries one. Software
may claim slots ahead of its header writes and doorbells, so doorbells arrive
out of order. Queue 0 is stopped once, by a software abort, by a disable while
it is active or by a job that retires with an error. Software disables the
queue in the error state and re-enables a disabled queue. The read client
holds two fetches and the write client two writes, each answered in order at
any later cycle. opw_sched takes the launch
register in any cycle and retires jobs in any order. Packet 0 of queue 0 may
suspend, and its RESUME from a queue outside the model may retire before or
after its own retire.

Each rule firing of ``clock`` is one cycle. Every stage reads the tables as
they were at the start of the cycle, and all writes of the cycle are merged
as in the RTL. The stages are the two doorbell stages, the fetch arbiter, the
address stage and the request register, the launch arbiter, the launch RAM
read stage and the launch register, the release FIFO, the context read ahead
of each read-index write and the write issue. Inputs that software and
opw_sched present are latched by separate rules and consumed by the next
cycle, so any combination can meet in one cycle.

A register request waits on the port until both doorbell stages are empty,
and is then held in the request register for one cycle or more. While it is
held, the fetch and launch arbiters skip its queue. An abort applies from the
second held cycle, or later while the error log has no room, which the model
chooses freely in every cycle. A disable applies once its queue has drained
and is refused while jobs are in flight, and an enable applies in its first
held cycle.

A command packet in the launch stages (the pick, the launch RAM read stage and
the launch register) is recalled whenever its queue has recall set, unless
opw_sched takes it from the launch register in that cycle. Recall is set for
a queue in two cases:

* a CTRL write of that queue that can abort or disable it is held, from the
  first held cycle on, so an abort recalls the packet at least one cycle
  before it applies
* the queue enters the error state in that cycle

A packet picked in the cycle its queue has recall set enters the RAM read
stage and is cancelled there, because the recall is kept for one cycle and
not applied to the pick. Only a queue that enters the error state meets a
pick, and it empties its entry in that cycle, so the cancel is not reported.
A recalled packet in the RAM read stage is not loaded into the launch
register, and a recalled launch register empties in the next cycle. The
recall of a RAM read stage or launch register packet is reported to the queue
table one cycle later, which then moves the buffer entry from launching back
to held if the queue is still active, or to empty otherwise. A queue that
leaves the active state also empties a launching entry in that cycle, unless
its packet launches then.

3.2 Properties
--------------

The model checks the same properties as the protocol model and, in addition,
those listed below.

===========================================  ===============================================
Property                                     Check
===========================================  ===============================================
Launch stages of a queue that is not active  Neither the launch RAM read stage, apart from
                                             a cancelled pick, nor the launch register holds
                                             a packet of a queue that is not active, and the
                                             queue's packet buffer entry is empty (invariant)
Cancelled pick                               A cancelled pick is of a queue that is not
                                             active and whose entry is not launching
Launch from a queue that is not active       opw_sched takes no packet whose queue was not
                                             active at the start of that cycle, and none
                                             after abort_queue of its queue
Jobs in flight when not active               The jobs in flight of a disabled queue or a
                                             queue in the error state never rise from one
                                             cycle to the next
Launch register                              The launch register is loaded only when it is
                                             empty or taken in that cycle
Recalled pick                                A pick is recalled only in the cycle its queue
                                             leaves the active state
Recall report                                At most one packet is recalled in a cycle. Its
                                             report finds the buffer entry of the queue
                                             launching or empty, never held, and never meets
                                             a launch of that queue
===========================================  ===============================================

3.3 Cases in one cycle
----------------------

The model also checks the table hazards below.

========================================  ====================================================
Case                                      Handling in the RTL that the model checks
========================================  ====================================================
Doorbell and fetch on one queue           The arbiter sees the old write index and fetches
                                          one cycle later
Two doorbells of one queue back to back   The write index of the check stage is bypassed to
                                          the read stage
Header acknowledgement and read-index     The acknowledgement sets the dirty bit after the
issue of one queue                        issue clears it, so the newer index is written too
Release acknowledgement and doorbell      The doorbell reads the read index one cycle before
                                          its check, which can only be older and stricter
Abort and launch pick of one queue        The held request stops the picks of its queue, so
                                          they never meet. A packet picked in the cycle the
                                          request is taken is recalled from the RAM read stage
                                          in the first held cycle, its entry returns to held
                                          one cycle later and is emptied when the abort
                                          applies. The packet stays in the ring
Abort and the launch register             A packet waiting in the launch register is recalled
                                          in the first held cycle of the abort, unless
                                          opw_sched takes it in that cycle. A packet taken
                                          then has launched before the abort applies
Disable of an active queue and a waiting  With no job in flight, the packet is recalled, its
packet                                    entry returns to held, the queue drains, and the
                                          disable applies, discards the entry and answers
                                          OKAY. With jobs in flight the disable is refused,
                                          the entry stays held and the packet is picked again
                                          after the request ends. A packet that opw_sched
                                          takes in the first held cycle has launched, and the
                                          disable is refused one cycle later
Job error and launch pick of one queue    A packet picked in the cycle of the error is
                                          cancelled in the RAM read stage, one there does not
                                          reach the launch register, and one in the launch
                                          register leaves it one cycle later. The buffer entry
                                          becomes empty at once
Recall report and a queue leaving         The report of a packet recalled by a held abort
                                          meets the abort if it applies in its second held
                                          cycle, and the entry becomes empty, not held
Queue leaving and launch of its packet    A packet that opw_sched takes in the cycle its queue
                                          leaves has launched, and abort_queue follows it
Abort during a fetch                      The response is dropped, and a disable waits for the
                                          fetch, the releases and the read-index writes
Launch and retire of one queue            Jobs in flight is summed per queue
RESUME retire ahead of the suspension     HELD goes to -1 and the barrier bit still waits on
                                          jobs in flight
========================================  ====================================================

3.4 Left out
------------

The model leaves out barrier packets, the packet buffer contents, malformed
packets, error responses, bad doorbells, the block enable (CTRL.ENABLE), enable
while a RESUME of the queue is outstanding, and the back-off interval, which
expires at an arbitrary later cycle. Queue 0 is stopped only once, so a
refused disable is not followed by an abort. Arbitration is round-robin as in
the RTL, over two queues.

A bad doorbell, an error response to a control write and a barrier or fetch
failure put a queue into the error state without a held register request, and
recall its packet in that cycle exactly as a job error does, so the job error
stands for all of them. Clearing CTRL.ENABLE recalls the packets of every
queue and stops the picks, and a recalled entry returns to held because the
queues stay active. It was left out because one more free input in every
state would multiply a state space that already takes most of the limit
(section 4), and the unit test enable_clear_recalls_launch covers it.

Because barrier packets are left out, the model does not cover the launch
arbiter picking a barrier packet while a command packet waits for opw_sched in
the launch register. The launch register is not offered to opw_sched while
the RAM read stage holds a packet, so the model, which lets opw_sched take the
register in any cycle, has every behaviour of the RTL there and some more. A
recall in that cycle empties the register as in any other. A barrier packet
picked in the cycle its queue enters the error state is cancelled in the RAM
read stage as a command packet is, and does not start. The unit test
barrier_passes_aborted_launch starts a barrier packet before, beside and after
an abort of a queue whose command packet waits in the launch register, and the
unit test error_at_pick steps a job error across the pick of a command packet
and of a barrier packet.

4. Results
==========

The results below were measured with ``make model`` on a shared machine with
two verifier threads, at a load average of 4 to 10 on eight cores. The times
are those reported by the verifiers. The whole target, with rumur and the C
compiles, took 4 minutes.

======================  ==========  =============  ========  =======
Model                   States      Rules fired    Time      Result
======================  ==========  =============  ========  =======
queue_protocol          2,402,267   13,402,856     41 s      Passed
cmdq_pipeline           9,724,561   31,658,448     195 s     Passed
======================  ==========  =============  ========  =======

Runs of the cmdq_pipeline model took 160 s to 250 s at load averages of 4 to
11, and runs of older versions at load averages of 18 to 40 took up to 1,339 s,
so ``make model`` stays within its limit only on a lightly loaded machine.
Earlier versions that gave queue 1 of the protocol model two packets, let the
pipeline model abort either queue, or checked liveness ran past the limit and
were cut down to the sizes above.

Two further runs, each with a temporary invariant that had to fail, showed
that the disable of an active queue reaches both of its outcomes. In one, a
disable recalls the packet from the RAM read stage in its first held cycle,
the entry returns to held in the second, and the disable applies in the
third. In the other, a refused disable leaves the packet held, and it is
picked and loaded into the launch register again.

A run with the cancel of a pick taken out of the model, so that a packet
picked in the cycle its queue fails goes on to the launch register, failed
the invariant on the launch stages of a queue that is not active.

5. Decisions
============

The following had to be decided while writing the models, and the RTL follows
each of them.

* Each queue has exactly one packet buffer entry, so a queue has at most one
  fetch in flight and its launch order follows from the fetch order.
* The fetch index advances when the packet launches, not when it is fetched,
  so an INVALID fetch and a discarded packet leave it unchanged.
* HELD is a signed count. A RESUME can retire before the retire of the packet
  that it resumes, because software may submit it as soon as the SUSPENDED
  completion record is visible. HELD then reads -1 until the suspension is
  retired, and a barrier-bit packet launches when jobs in flight are 0 and
  HELD is 0 or less.
* A disable with no job in flight is held until the queue's fetch, header
  releases and read-index writes have finished. This keeps a late fetch
  response or release from landing in a re-enabled queue.
* Fetching and launching from a queue stop while any register request of
  that queue is held, so an abort or disable never meets a pick of its queue.
  This keeps a returned packet from launching on a queue that a disable then
  leaves disabled.
* A command packet in the launch stages is recalled, unless opw_sched takes
  it in that cycle, from the first held cycle of a CTRL write that can abort
  or disable its queue and in the cycle its queue enters the error state. The
  launch register can otherwise hold the packet for as long as opw_sched is
  busy, and the packet would launch on a queue that is no longer active.
  Recalling from the first held cycle empties the launch stages before an
  abort applies, and lets a disable drain a queue whose packet waits for
  opw_sched.
* A packet picked in the cycle its queue enters the error state is cancelled
  one cycle later in the RAM read stage, which keeps the recall off the
  combinational path of the pick.
* A recalled packet keeps its header and its fetch index. Its buffer entry
  returns to held while the queue stays active, so it is picked again once a
  refused disable ends, and is emptied otherwise, so it is fetched again after
  the queue is restarted.
* A disable of an active queue with no job in flight recalls the waiting
  packet and applies once the entry is held again, and is answered OKAY, as
  the CTRL table of Opuwo-DBA Interface, section 4.2 gives.
* abort_queue of a queue is not sent while a packet of that queue is in the
  launch stages or its buffer entry is launching, so opw_sched sees a launch
  of the cycle in which the queue left the active state first and ends that
  job too.
* A failed header release leaves the read index where it was, because the
  slot still holds a valid header.
* Software must not enable a queue while a RESUME of one of its packets is
  outstanding, because enabling clears HELD.

6. Counterexamples
==================

Each counterexample below came from a model run, and the tests named are
directed cases of the opw_cmdq unit testbench.

==  ==================================================  =====================================  ===========================
#   Trace                                               Fix                                    Test
==  ==================================================  =====================================  ===========================
1   Packet 0 of queue 0 completes SUSPENDED, software   HELD made signed, the barrier bit      resume_retires_first
    submits its RESUME through queue 1, and the         waits for HELD of 0 or less
    RESUME retires before the suspended retire
    reaches the block. HELD would be decremented at
    0, and with a decrement at 0 ignored it would
    stay 1 after the suspension retires, so the
    barrier-bit packet behind it would never launch.
2   Queue 0 fetches packet 0, and software writes       A command packet in the launch         abort_withdraws_launch,
    CTRL ABORT. The launch arbiter picks the packet     stages is recalled from the first      abort_meets_launch_ready
    in the cycle the request is taken, it reaches the   held cycle of a CTRL write that can
    launch register in the first held cycle, and the    stop its queue and in the cycle its
    abort applies in the second held cycle with the     queue enters the error state, unless
    packet still waiting there. opw_sched can then      opw_sched takes it in that cycle
    take it from a queue in the error state, and its
    jobs in flight rise from 0 to 1.
==  ==================================================  =====================================  ===========================

Both tests hold the packet in the launch register before the abort is written,
and abort_meets_launch_ready offers it to opw_sched in the cycles around the
abort. A pick in the cycle the request is taken is checked by the model only.
The other causes of a recall are covered by job_error_withdraws_launch,
bad_doorbell_withdraws_launch, release_error_withdraws_launch,
disable_recalls_launch, enable_clear_recalls_launch and
barrier_passes_aborted_launch, and a queue error in the cycle of a pick by
error_at_pick. With the recall taken out of the model (recall never set), the
verifier fails the invariant on the launch stages of a queue that is not active
on the trace of counterexample 2 after 8,362 states.

The other failures seen while the models were written were faults of the
models themselves (a job retiring and writing a suspended record at once), and
none of them pointed at the protocol or the RTL.
