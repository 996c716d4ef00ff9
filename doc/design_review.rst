.. =============================================================================
.. design_review.rst : Review findings of the Opuwo-DBA plan
.. =============================================================================

##########################
Opuwo-DBA Design Review
##########################

=====================
1. Plan review
=====================

The architecture plan was reviewed against the requirements before design work
began. The reviewers had no part in the plan and worked concrete cases through
it step by step, including operations that meet on the same state, full
queues, errors in mid-operation and the budgets. Only faults shown by a failing
case were reported. Each finding was fixed in the plan before the RTL was
written, and the fixes are stated as rules in the Opuwo-DBA Interface
Specification.

The findings are listed below. A test marked "known issue" runs in the test
list but still fails, and dv/tests/known_issues.list gives its reason.

====  ==========================================  ========  ==========================================  ==============================
ID    Failing case                                Severity  Fix                                         Test or run
====  ==========================================  ========  ==========================================  ==============================
R1    A sort of 32 Ki + 1 records ends run        Critical  A pass that reads memory written by an      test_sort_multirun_fence
      generation with a one-record second run.              earlier pass of its job starts only when
      The merge pass reads that run while its               the job has no write awaiting a B
      write still waits for its B response and              response (Interface Specification,
      gets stale data. Partition to build,                  section 15.1).
      chains to probe and merge to merge fail
      the same way.
R2    A probe on an all-equal build side waits    Critical  The fetch, signal, control and chain        test_rd_stalled_consumer
      on chain reads while the scan holds all               clients own their read IDs. Bulk clients    (opw_rd unit test),
      64 read IDs and reorder slots. The chain              issue only with consumer space and are      test_dispatch_under_load
      reader never gets a slot, the block                   capped (section 16.2).
      hangs, and every queue's fetches stop.
      A doorbell under a merge pass also
      misses its 16 cycles.
R3    Probes p0 to p3 enter together, p0          Critical  Probes retire in input order through a      test_join_probe_suspend
      follows a chain while p1 and p2 emit,                 window of 64 sequence numbers and emit
      and the output region fills. One cursor               their matches in a fixed order, so the
      cannot describe what was emitted, so a                output order of a probe pass depends only
      resume duplicates or loses matches.                   on the data. The continuation keeps the
                                                            count of records emitted, and a RESUME
                                                            builds and probes again and skips them
                                                            (section 13).
R4    A partition of 1 Mi records into a          Critical  The region is checked against the           test_partition_region_small
      900 Ki region suspends at the first                   histogram total before the scatter, which
      record past the end while other                       never suspends (section 11.3).
      partitions still sit in staging, so
      records are lost or split.
R5    Four probes a cycle need eight bucket       Major     Eight read ports, two per probe lane,       perf_join_probe (known
      reads, but four read ports cap the probe              candidate buckets in opposite bank          issue), hash-join unit
      at about 1.8 a cycle against 2.5.                     halves, reads of one line combined.         testbench rate
R6    Build rows 5 and 6 share a bucket. Row 6    Critical  In-flight bucket lines are forwarded to     test_spm_order (opw_spm unit
      reads the line before row 5's write                   later inserts, and the scratchpad           test),
      lands, both take slot 0 and a tuple is                performs a bank's accesses in grant         test_join_build_same_bucket,
      lost.                                                 order (section 15.1).                       hash-join unit
                                                                                                        testbench
R7    A nullable 64-byte string key needs 65      Major     Keys hold up to 64 value bytes and up to    test_sort_long_nullable_key
      bytes, and four nullable 16-byte                      68 bytes with null bytes, within the
      columns need 68, beyond a 64-byte key.                80-byte slot (section 8).
R8    A sorted or low-cardinality input drains    Major     A 128 KiB staging pool per merge tree,      perf_merge_skewed
      one merge leaf at a time. A 4 KiB ring                two bursts guaranteed per leaf and the
      per leaf covers 64 beats of a 300-cycle               rest given to the leaf whose last staged
      latency, so the pass runs near 0.8                    key is smallest.
      records a cycle.
R9    At 80 percent occupancy with two choices    Major     Overflow chains use an on-chip overflow     perf_join_probe
      about 4 percent of buckets overflow, so               area first and continue in memory only      (known issue),
      about 8 percent of probes wait 300                    when it is full.                            test_join_chain_spill
      cycles on a chain in memory.                                                                      test_join_dup_key_chain_area
                                                                                                        (perf list)
R10   A 64-byte merge node compares two 64-byte   Critical  Nodes carry a 64-bit key code and the       perf_sort_long_keys
      keys in its one-cycle select loop, which              leaf index, records stay in the leaf
      misses 1876 ps, and 31 such nodes exceed              FIFOs, and equal codes fall back to a
      the cell budget.                                      multi-cycle full compare.
R11   512 equality comparators for in-lists of    Critical  8-byte comparators, longer strings at 8     opw_filt synthesis
      up to 65 bytes come to about 350,000                  bytes a cycle, in-lists sorted and          (about 301,600 cells,
      cells.                                                searched in four pipelined steps            known issue)
                                                            (section 9).
R12   The scratchpad crossbar, ECC and            Critical  The bank slice and the crossbar are         make synth-unit of each
      pipeline come to about 95,000 cells,                  separate layout units.                      slice, make pnr of the
                                                                                                        bank slice
      beyond one layout run in 24 GB, and the
      256 KiB setting only shrinks bank depth.
R13   A random gather holds every unreserved      Critical  Two fetch, two signal, one job-control and  test_rd_stalled_gather of the
      read ID while a barrier signal read holds             one chain burst are kept for their IDs,     rd unit testbench,
      the one ID of opw_cmdq. A doorbell on an              fetches go first at the AR pick, and a      test_dispatch_under_gather
      idle queue then waits about 300 cycles                gather borrows at most 56 IDs, only from
      for an ID, against 16.                                bursts that no control ID uses
                                                            (section 16.2).
R14   An abort ends job A at cycle t and job B    Critical  Every unit registers the job mask of a      test_abort_engine_reuse,
      starts on A's engines at t+1, when each               kill at its input and applies the bit of    test_abort_engines_next_job
      engine applies A's kill from its input                its own job. The scheduler hands a killed   of the scheduler unit
      register and clears B's first beat.                   job's engines to another job only after     testbench
                                                            the kill has passed those registers
                                                            (sections 14.2 and 15.1).
R15   A SORT of 64-byte string keys with a        Major     A compare on a beat of one long value       rate_string64 of the filter
      compare predicate on the key passes 0.5               takes the whole 64 bytes in one cycle.      unit testbench (0.87 rows a
      rows a cycle at 8 bytes a cycle, below                IN and RANGE on long strings still          cycle against 0.9),
      the port's one row a cycle.                           compare 8 bytes a cycle.                    test_filter_long_string_rate
                                                                                                        (known issue)
====  ==========================================  ========  ==========================================  ==============================

=====================
2. Second review
=====================

A second review of the settled plan worked five more cases. Each one is now a
rule of the Interface Specification, listed below.

====  ==========================================  ========  ==========================================  ==============================
Case  Failing case                                Severity  Rule                                        Test or run
====  ==========================================  ========  ==========================================  ==============================
1     A join key is nullable on the build side    Critical  A key column pair is nullable when either   test_join_nullable_key
      only. The build keys carry a null byte                side has nulls, and then both sides carry
      and the probe keys do not, so equal                   the null byte for hashing, partitioning
      values never match.                                   and comparison (section 8.2).
2     Two producers claim slots 4 and 5 and       Major     A doorbell that does not move the write     test_doorbell_out_of_order
      ring 6 before 5. The doorbell of 5 moves              index forward is stale and ignored. Only
      the write index backwards and puts a                  a doorbell more than the ring size ahead
      healthy queue into the error state.                   of the read index is an error (section
                                                            5.2).
3     A barrier-bit packet follows a job that     Critical  A suspended packet holds the barrier bit.   test_barrier_after_suspend
      suspended. The job has left the job                   HELD counts such packets, a barrier-bit
      table, so the barrier bit sees no job in              packet waits for HELD = 0, and the
      flight and launches before the resumed                RESUME must go through another queue when
      work has finished.                                    a barrier-bit packet follows (section
                                                            13.3).
4     A build side of billions of rows is         Major     Both sides are partitioned by hash, an      test_join_large_build (perf
      partitioned once, and a large partition               oversized partition is partitioned again    list)
      spills into long memory chains that each              with fresh hash bits, and chains remain     test_join_chain_spill,
      cost 300 cycles a hop.                                only for duplicates that hashing cannot     test_join_dup_key_chain_area
                                                            separate (section 12.3).                    (perf list)
5     Packet fetches, signal reads and            Major     Packet fetch has read ID 0 with a pool of   test_dispatch_under_load
      descriptor reads share one control read               16 single-beat reads in flight, and
      ID. A slow descriptor read holds every                signal reads and job control reads have
      fetch behind it, and an idle queue                    IDs 1 and 2 (section 16.2).
      misses its 16-cycle dispatch.
====  ==========================================  ========  ==========================================  ==============================

===========================
3. Protocol model findings
===========================

The findings of the Murphi models of the queue protocol and of the opw_cmdq
fetch pipeline are listed in this section, each with the rule it led to and the
test made from its counterexample.

The table below lists those findings.

====  ==========================================  ========  ==========================================  ==============================
ID    Failing case                                Severity  Fix                                         Test or run
====  ==========================================  ========  ==========================================  ==============================
M1    A job suspends and software submits its     Major     HELD is a signed count and the barrier      resume_retires_first (opw_cmdq
      RESUME through another queue at once. The             bit waits for HELD of 0 or less (section    unit testbench),
      RESUME retires before the suspended job's             13.3).                                      test_barrier_after_suspend,
      retire reaches opw_cmdq, so HELD would be                                                         make model
      decremented at 0 and stick at 1, and the
      barrier-bit packet behind it would never
      launch.
M2    A queue is disabled while its fetch or a    Major     The write that disables a queue is          restart_during_fetch (opw_cmdq
      header release is outstanding, and is                 answered only when the queue's fetch,       unit testbench), make model
      enabled again. The late response lands                header releases and read-index writes
      in the new ring.                                      have finished (section 4.2).
M3    An abort reaches opw_sched before the       Minor     abort_queue is not sent while a packet of   abort_with_barrier_waiting
      launch of a packet of the same queue,                 the queue is in the launch stages, so the   (opw_cmdq unit testbench),
      so that job is never ended.                           launch arrives first and its job is         make model
                                                            ended with the others.
====  ==========================================  ========  ==========================================  ==============================

M2 and M3 were decisions taken while writing the pipeline model rather than
counterexamples of a run, and the model checks the rule that each one states.

===============================
4. Review of the engine changes
===============================

The record path behind the scan, the filter program loads, the burst write
client of the partitioner, the on-chip JOIN passes and the resume of a probe
pass were reviewed before they were built, by a reviewer who had no part in
them and worked concrete cases through each change. The findings are listed
below with their outcome.

====  ==========================================  ========  ==========================================  ==============================
ID    Failing case                                Severity  Fix or reason for none                      Test or run
====  ==========================================  ========  ==========================================  ==============================
F1    A SORT with a RANGE predicate on its key    Major     Each predicate has its own four-lane        Rate checks of the filter
      and an EQ predicate on another column                 evaluator, and records wait for their       unit testbench
      gets two predicate evaluations of four                tile's mask in a queue. Two predicates      (``make -C dv/unit/filt
      rows a cycle, so opw_bsort receives 2.0               give 3.87 rows a cycle and eight on one     test``)
      records a cycle, and eight predicates                 column 3.90.
      give 0.5.
F2    A JOIN fails its filter check and the       Minor     The retire interface carries the job        test_errlog_job_and_record,
      write of its completion record returns                error and the record write error apart,
      SLVERR. Two log entries are expected,                 and opw_cmdq logs the job error first and   record_error_entries (opw_cmdq
      but only the completion error is logged.              the record error after it (section 14.1).   unit test),
                                                                                                        test_completion_error
                                                                                                        (opw_sched unit test)
F3    Two program bursts of a filter are in       Minor     The program read multiplexer keeps the      test_errlog_program_burst
      flight and the first returns SLVERR. The              AxADDR of each filter burst in flight in a
      log shows the address of the second.                  small FIFO and logs that of the burst
                                                            whose response carries the error.
F4    The input of a PARTITION changes between    Minor     Software must leave the descriptor,         Rule (section 13.1)
      its histogram and scatter passes, so the              tables and filter program unchanged until
      scatter finds more records for a                      the completion record (section 13.1).
      partition than were counted.
F5    A filter on a non-key column of the build   Minor     Only passes that scan the input tables      test_join_filter_partitioned
      side of a partitioned JOIN reaches the                are filtered, and record scans of
      per-partition build pass, whose record                partitions get a pass-all command.
      scan has no such column.
F6    A memory chain line is written twice        Minor     Writes with one AWID are performed in       test_join_build_same_bucket
      while the first write awaits its B                    issue order, and the chain writer uses
      response. A memory that reorders them                 one AWID (section 16.2).
      loses a tuple.
F7    The continuation of a probe pass was        Minor     The rule and finding R3 now describe the    test_join_probe_suspend
      described with a count per probe of the               emitted count with a deterministic probe
      window, which the built scheme does not               order.
      keep.
====  ==========================================  ========  ==========================================  ==============================


==============================
5. Review of the chain reader
==============================

The memory chain walk of a JOIN partition of one key was reviewed before it
was changed. Three ways to keep more chain lines in flight were worked through
the same cases: four read IDs for the chain reader, bulk IDs lent to it, and
several bursts in request order on read ID 3. The last was chosen with 21
bursts in flight, because it is the only one that failed none of the cases and
it keeps the chain a single entry of the control arbitration. The findings
below hold for every one of the three and are fixed in the built design.

====  ==========================================  ========  ==========================================  ==============================
ID    Failing case                                Severity  Fix or reason for none                      Test or run
====  ==========================================  ========  ==========================================  ==============================
C1    An error response on a chain line read      Major     An error ends the job only when the probe   memory_error_dropped_line
      ahead of its link ends the job, but which             uses the line, and an error on a dropped    (hash-join unit testbench),
      lines are read ahead depends on arrival               line has no effect (section 12.4).          test_rd_chain_bursts
      timing, so the outcome cannot be                                                                  (opw_rd unit test)
      predicted.
C2    The scratch region is only 64-byte          Minor     The first burst of a walk ends at its       burst_in_block assertion of
      aligned, so a 16-line chain burst crosses             aligned 1 KiB block and later bursts are    opw_hjoin_walk,
      a 4 KiB boundary in 15 of 64 positions                whole blocks (section 12.4).                test_join_chain_spill
      and is split into two bursts.
C3    A walker ring of 32 lines holds only two    Major     The ring holds 16 lines for each of the     memory_chain_rate
      bursts, about 0.095 lines a cycle at 300              21 bursts in flight, 336 in all, in RAM.    (hash-join unit testbench),
      cycles of latency.                                                                                test_join_dup_key_chain_area
                                                                                                        (perf list)
C4    A suspended or ended job frees its entry    Major     The completion record is written only       test_rd_chain_bursts
      while chain bursts are still on the port,             after the last beat of every read burst     (opw_rd unit test),
      and a late beat reaches a new job with                of the job (section 15.1).                  test_join_abort_chain_barrier
      the same index.
====  ==========================================  ========  ==========================================  ==============================

========================================
6. Review of the queue and route changes
========================================

Three changes were reviewed after they were built, by a reader who had no part
in them and worked cases by hand through the specification and the RTL: the
record route and the normalizer and record-scan selects moved from the top
level into the filter, which became two layout units; a job's completion
record built only once the write port shows the job idle with its error
report taken; and HELD of a RESUME's origin counted down only for a RESUME
that completes OK. The one finding is listed below. In the record route the
reader worked kills in every pass state, a failed program load, back-to-back
commands of different jobs and the record scans that bypass the normalizer,
and found that the two copies of the pass state agree in each. A beat of a
killed job that entered the column queue after the kill ended would block
the queue, and whether the scan can deliver one was not settled.

====  ==========================================  ========  ==========================================  ==============================
ID    Failing case                                Severity  Fix or reason for none                      Test or run
====  ==========================================  ========  ==========================================  ==============================
Q1    A RESUME of an accepted continuation        Critical  A job's status is final from the cycle in   test_abort_after_record
      builds its OK record in cycle t, and its              which its record is built, and the job      (opw_sched unit test),
      queue is aborted in cycle t+1, before the             table asserts that it never changes after   status_final_once_built
      phase write of the sequencer lands. The               that cycle (section 15.1).                  assertion of opw_sched_table
      retire carries ABORTED while the record
      says OK, so HELD of the origin stays 1
      and no barrier-bit packet of that queue
      launches again.
====  ==========================================  ========  ==========================================  ==============================

=====================================
7. Review of the launch-stage recall
=====================================

The recall of a command packet from the launch stages of ``opw_cmdq`` was
reviewed twice by readers who had no part in it. The first reader worked
concrete cases through the proposal and the RTL before it was built: an abort
with opw_sched busy or its job table full, opw_sched taking the packet in the
cycle of the abort or the cycle before, a pick or the data stage meeting a job
error or a bad doorbell, a barrier packet passing the waiting command packet,
and an abort while a header release of the queue is outstanding. None of these
showed a fault of the proposal. The faults below were found in the cases around
it. The second reader worked the built change cycle by cycle, ran the unit
testbench with three further random cases that toggle CTRL.ENABLE, in which no
assertion fired, and found no functional fault. Its findings follow the first
reader's in the table. The mend of the launch pick (L9) was read by a third
reader, who worked a queue error and a cleared CTRL.ENABLE across the pick, the
data stage and the launch register for command and barrier packets, ran the old
and the new launch stage side by side on random inputs with 1 to 64 queues,
which gave the same outputs wherever no recall met a pick, and found no
functional fault. Two assertions of the launch stage that it showed could never
fail were taken out.

====  ==========================================  ========  ==========================================  ==============================
ID    Failing case                                Severity  Fix or reason for none                      Test or run
====  ==========================================  ========  ==========================================  ==============================
L1    A CTRL disable of an active queue with no   Major     A held CTRL write that can abort or         disable_recalls_launch
      job in flight, while its packet waits for             disable the queue recalls the packet from   (opw_cmdq unit testbench)
      opw_sched, is held until opw_sched takes              the first cycle of the request. The entry
      the packet and is then refused, against               returns to held, so the disable applies
      section 4.2.                                          and discards it.
L2    Clearing CTRL.ENABLE leaves a packet in     Major     The launch stages recall every command      enable_clear_recalls_launch
      the launch register, which launches when              packet while CTRL.ENABLE is clear.          (opw_cmdq unit testbench)
      opw_sched takes it, against section 4.1.
L3    opw_sched takes a command packet while a    Minor     The launch register is not offered while    random_mixed seeds 4 and 5
      barrier packet starts from the data                   the data stage holds a packet, so both      (opw_cmdq unit testbench)
      stage, so the launch is reported a cycle              launches are never reported in one cycle.
      late. A STATUS read in the cycle between
      reads one job too few, also in the error
      state.
L4    The proposal took the abort from the apply  Minor     The abort and the disable are taken from    ``make synth-unit``, Opuwo-DBA
      term of ``opw_cmdq_access``, which is                 the held request, a decode of registers.    Implementation, section 4.1.3
      formed from its input ports, so the recall            The bad doorbell term stays combinational
      would lengthen paths that already fail the            in ``opw_cmdq_access``.
      split budgets.
L5    A disable or a cleared CTRL.ENABLE that     Minor     Section 15.1 gives both outcomes.           None, specification only
      meets a launch had no outcome in the
      specification.
L6    Two counters of the queue testbench count   Minor     They count barrier starts beside a          random_mixed seeds 4 and 5
      an event that can no longer happen.                   waiting command packet.                     (opw_cmdq unit testbench)
L7    The recalled queue register takes the       Minor     It is loaded only with a recall.            opw_cmdq unit testbench
      queue of the launch register every cycle,
      which has no reset.
L8    The pipeline model let opw_sched take the   Major     The model recalls the packet as the RTL     ``make model``
      launch register of a queue that had left              does, reports the recall a cycle later
      the active state, so it checked a launch              and checks that nothing of a queue that
      stage that the RTL no longer has.                     is not active launches.
L9    The recall of a pick and the launch taken   Minor     A packet picked in the cycle its queue is   error_at_pick (opw_cmdq unit
      term lengthened the launch pick, and                  recalled is cancelled in the data stage     testbench), ``make
      ``launch_ready_i`` to                                 from a registered recall. The pick runs     synth-unit``, Opuwo-DBA
      ``launch_pick_queue_o`` went from                     two searches that ``launch_ready_i`` only   Implementation, section 4.1.3
      -613.1 ps to -797.9 ps at the slow                    selects, and ``enable_i`` only qualifies
      corner.                                               the pick.
====  ==========================================  ========  ==========================================  ==============================
