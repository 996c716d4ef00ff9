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
out of order, and it may abort, disable and re-enable queue 0 once. The read
client holds two fetches and the write client two writes, each answered in
order at any later cycle. opw_sched takes the launch register in any cycle and
retires jobs in any order. Packet 0 of queue 0 may suspend, and its RESUME
from a queue outside the model may retire before or after its own retire.

Each rule firing of ``clock`` is one cycle. Every stage reads the tables as
they were at the start of the cycle, and all writes of the cycle are merged
as in the RTL. The stages are the two doorbell stages, the fetch arbiter, the
address stage and the request register, the launch arbiter and launch
register, the release FIFO, the context read ahead of each read-index write
and the write issue. Inputs that software and
opw_sched present are latched by separate rules and consumed by the next
cycle, so any combination can meet in one cycle.

3.2 Cases in one cycle
----------------------

The model checks the same properties as the protocol model and, in addition,
the table hazards below.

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
Abort and launch pick of one queue        The pick wins, the packet launches and abort_queue
                                          waits until it has left the launch stages
Abort during a fetch                      The response is dropped, and a disable waits for the
                                          fetch, the releases and the read-index writes
Launch and retire of one queue            Jobs in flight is summed per queue
RESUME retire ahead of the suspension     HELD goes to -1 and the barrier bit still waits on
                                          jobs in flight
========================================  ====================================================

3.3 Left out
------------

The model leaves out barrier packets, the packet buffer contents, malformed
packets, error responses, enable while a RESUME of the queue is outstanding,
and the back-off interval, which expires at an arbitrary later cycle.
Arbitration is round-robin as in the RTL, over two queues.

Because barrier packets are left out, the model does not cover the launch
arbiter picking a barrier packet while a command packet waits for opw_sched in
the launch register. In the cycle where that barrier packet starts and
opw_sched takes the command packet, the launch event of the command packet is
reported one cycle later. The unit tests abort_with_barrier_waiting,
random_mixed_seed4 and random_mixed_seed5 cover this path.

4. Results
==========

The results below were measured with ``make model`` on a shared machine with
two verifier threads, at a load average of about 18 on eight cores. The times
are those reported by the verifiers. The whole target, with rumur and the C
compiles, took 5 minutes 47 seconds.

======================  ==========  =============  ========  =======
Model                   States      Rules fired    Time      Result
======================  ==========  =============  ========  =======
queue_protocol          2,402,267   13,402,856     107 s     Passed
cmdq_pipeline           7,826,279   25,468,565     1,339 s   Passed, over the limit
======================  ==========  =============  ========  =======

The cmdq_pipeline figures are those of the model after the queue contexts of
opw_cmdq moved into RAM, which added a context read stage ahead of each
read-index write. That run was made at a load average of 30 to 40, where
``make model`` stopped both models at its 5-minute limit. The model passed
when it was run alone without the limit, but it grew by 16 percent in states,
so it is listed as a known issue until it is cut down or shown to finish
within the limit on an unloaded machine.
Earlier versions that gave queue 1 of the protocol model two packets, let the
pipeline model abort either queue, or checked liveness ran past the limit and
were cut down to the sizes above.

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
  releases and read-index writes have finished, and fetching and launching
  from that queue stop meanwhile. This keeps a late fetch response or release
  from landing in a re-enabled queue, and a returned packet from launching on
  a queue that the disable then leaves disabled. The pipeline model does not
  hold the launch, because it disables a queue only in the error state, where
  nothing launches.
* abort_queue of a queue is not sent while a packet of that queue is in the
  launch stages, so opw_sched sees the launch first and ends that job too.
* A failed header release leaves the read index where it was, because the
  slot still holds a valid header.
* Software must not enable a queue while a RESUME of one of its packets is
  outstanding, because enabling clears HELD.

6. Counterexamples
==================

Each counterexample below came from a model run and is a directed test in the
opw_cmdq unit testbench.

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
==  ==================================================  =====================================  ===========================

The other failures seen while the models were written were faults of the
models themselves (a job retiring and writing a suspended record at once), and
none of them pointed at the protocol or the RTL.
