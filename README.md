# Opuwo-DBA

Opuwo-DBA is a relational sort, partition and join offload engine. Host
software places 64-byte command packets in up to 64 user-mode ring queues in
host memory and rings a doorbell. The block fetches each packet once its header
shows hardware ownership, expands the command into passes, streams columnar
tables through the key normalizer into the sort engines, writes the result back
and then writes a completion record that software or a barrier packet waits on.
Up to 16 jobs are in flight. All memory traffic uses one 512-bit AXI4 master
port with the PASID on AxUSER, and all register traffic one AXI4-Lite slave
port. The specification is doc/interface.rst.

## 1. Block diagram

```
             AXI4-Lite                                          irq_o
                 |                                                ^
            +----v-----+  doorbells, queue registers   +---------+|
            | opw_csr  |------------------------------>| opw_cmdq|+
            +----------+<------------ error log -------+----+----+
                                                   launch |  ^ retire
                                                          v  |
                               +---------------------+ opw_sched +--------------+
                               | descriptors, passes +-----------+ completions  |
                               v                                                 v
  AXI4 AR/R <-> +--------------------+  columns  +----------+  records  +-----------+
                |  opw_rd            |---------->| opw_norm |---------->| opw_bsort |
                |  control clients,  |           +----------+           +-----+-----+
                |  scan engine,      |                                  groups|
                |  refills, reorder  |<-- refill --+   +---------------------v-----+
                +--------------------+             +---| opw_merge merge0, merge1  |
                                                       +----+-------------+--------+
                                         scratchpad ports   |  records    |
                                     +----------------------v--+    +-----v-----+
                                     | opw_spm 16 banks SECDED |    |  opw_wr   |<-> AXI4 AW/W/B
                                     +-------------------------+    +-----------+
```

opw_cmdq also reads packets and barrier signals through opw_rd and releases
headers and writes read indexes through opw_wr. opw_filt, opw_part and
opw_hjoin are specified but not built, and their scratchpad ports and streams
are tied off in opw_top.

## 2. Features that work today

The features below run end to end in the top-level tests (`make test`).

| Feature                                                   | Shown by                                  |
|-----------------------------------------------------------|-------------------------------------------|
| 64 ring queues, doorbells with the stale and over-range rules | test_doorbell_out_of_order, test_bad_doorbell |
| Ownership by header, back-off and re-fetch of INVALID slots | test_invalid_header_backoff             |
| Header release before the read-index write-back           | scoreboard on every test                  |
| Barrier bit, BARRIER_AND and BARRIER_OR, HELD after a suspension | test_barrier_and_or, test_barrier_after_suspend |
| Abort and the queue error state                           | test_queue_abort_with_barrier_waiting     |
| SORT of signed and unsigned integers, binary32, binary64 and strings, ascending and descending, nulls first or last | test_sort_* |
| Run generation and merge passes with the R1 write fence   | test_sort_multirun_fence                  |
| Suspend on a full output region and RESUME                | test_sort_suspend_resume, test_sort_suspend_merge |
| Descriptor checks, memory error responses                 | test_invalid_descriptor, test_memory_error |
| Reset alone, in mid-traffic and with an access in the first cycle after it | test_reset_idle, test_reset_mid_traffic, test_access_first_cycle_after_reset |

## 3. Measured results

The figures below were measured in this tree. The targets are the customer's
and are not changed by the results. Each figure names the command that
measured it.

| Figure                                              | Target           | Measured                  | Measured by                                     |
|-----------------------------------------------------|------------------|---------------------------|-------------------------------------------------|
| Doorbell handshake to fetch ARVALID, idle queue     | 16 cycles or less | 9 cycles                 | `make test` (test_dispatch_idle)                |
| The same while two other queues run sorts           | 16 cycles or less | 9 cycles                 | `make test` (test_dispatch_under_load)          |
| Sort of 1 Mi 16-byte records, run generation        | 3.4 records a cycle | 3.37 records a cycle          | `make -f dv/test.mk perf` (perf_sort_1m)        |
| Same job, merge pass of 32 runs                     | 3.4 records a cycle | 3.66 records a cycle           | `make -f dv/test.mk perf` (perf_sort_1m)        |
| Bitonic run generator alone, 16-byte records        | 3.4 records a cycle | 3.96 records a cycle   | `make -C dv/unit/bsort test`                    |
| Scan of one dense 8-byte column                     | 1 beat a cycle   | 0.93 beats a cycle        | `make -C dv/unit/rd`                            |
| Queue protocol model                                | no error         | no error, 2,402,267 states | `make model`                                   |
| opw_cmdq fetch pipeline model                       | no error         | no error, 6,758,276 states | `make model`                                   |

All performance runs use 300 cycles of read and write-response latency and 5
percent random stalls on every channel. Synthesis and layout results are in
doc/implementation.rst.

## 4. Running the tests

Continuous integration runs the command below from the repository root.

    make lint test elab mutants

`make test` builds the top-level Verilator model once, generates the test tables
with NumPy, runs every test of dv/tests/tests.list and then every unit testbench
under dv/unit/. It prints one line per test and closes with a line of the form
`N passed, N failed`. Tests listed in dv/tests/known_issues.list are run and
reported as KNOWN, and they do not fail the target. A missing tool or file, a
crash or a time-out counts as a failure.

The other test targets are listed below.

| Command                                   | Runs                                                   |
|-------------------------------------------|--------------------------------------------------------|
| `make -f dv/test.mk perf`                 | Performance runs and long tests of dv/tests/perf.list  |
| `make -f dv/test.mk sim`                  | Builds the simulator only (build/verif/obj)            |
| `build/verif/obj/Vopw_tb_top +test=NAME`  | One test; `+seed=`, `+stall=`, `+rd_latency=`, `+timeout=` and `+trace_axi` change the run |

The testbench (dv/tb) drives opw_top through an AXI4-Lite host model and an
AXI4 memory model with 300 cycles of latency, 5 percent random stalls on every
channel, out-of-order responses across IDs, PASID translation and error
injection by address range. Expected results come from the C reference model
in dv/model, which executes the same packets against its own memory image.
The scoreboard compares memory at every completion record and again at the end
of each test. Logs are written to build/verif/logs.

`make model` runs the two Murphi models with rumur outside CI, `make mutants`
runs the planted faults of dv/mutants/table.tsv for the units listed in
dv/mutants/ci_units, and `make synth` and `make pnr UNIT=<module>` run the
OpenROAD flow as doc/implementation.rst describes. The Python packages used
are NumPy only.

## 5. Documents

| Document                  | Content                                                  |
|---------------------------|----------------------------------------------------------|
| doc/interface.rst         | Interface specification: ports, registers, formats, rules |
| doc/design_review.rst     | Review findings, their fixes and the tests that cover them |
| doc/model_checking.rst    | The Murphi models, their scope and results               |
| doc/implementation.rst    | Synthesis and layout flow, constraints and results       |
| sw/include/opw_regs.h     | Register header for software                             |

## 6. Known issues

Each line gives the issue and its reason.

| Issue | Reason |
|-------|--------|
| PARTITION, JOIN and filtered SORT packets end with INVALID_DESCRIPTOR | opw_part, opw_hjoin and opw_filt are specified but not built. Their tests (test_partition_*, test_join_*, test_sort_filter, perf_join_*) run and fail as listed in dv/tests/known_issues.list |
| Run generation of the 1 Mi-record sort reaches 3.37 records a cycle against 3.4 (perf_sort_1m) | The first measurement gave 3.32, and raising the scan and refill burst limits gave 3.37. The remaining loss has not been located. The merge pass of the same job meets its target at 3.66 |
| Sorted or low-cardinality input merges at about 1 record a cycle (perf_merge_skewed) | One leaf supplies one key code a cycle when a single leaf wins every round |
| Keys over 8 bytes with equal 8-byte prefixes merge slowly (0.24 records a cycle in the tied-prefix unit test) | Offset-value codes were not built. Equal codes go to a pipelined full-key compare instead |
| Bitonic run generator below port rate for 32-byte slots (1.21 records a cycle) and all-equal 80-byte keys (0.11) | Keys over 8 bytes are sorted one group at a time through the tie-break rounds |
| Error-log entries of job errors carry address 0 | The retire interface from opw_sched to opw_cmdq has no address field |
| A suspended SORT resumes by running the suspended pass again and skipping the records already emitted | The continuation holds the emitted count only, not the per-leaf counts of the plan |
| Every SORT ends with SCRATCH_OVERFLOW in the layout configuration (256 KiB scratchpad) | Run generation needs 17 or 18 of the 32 scratchpad segments, and the reduced scratchpad has 4 |
| Units far over the 40,000-cell layout guide: opw_spm (about 205,000 cells), opw_rd (343,415), opw_wr (227,282), opw_bsort (about 140,000), opw_cmdq and opw_merge (not mapped, both large) | Flop-based queue contexts, response FIFOs, stream packers and the full 16 x 16 scratchpad crossbar. They need RAM-based tables and further layout splits |
| Timing closed only for opw_csr, opw_spm_bank and the library | opw_rd showed -4.4 ns and -2.82 ns paths, both changed since and not timed again. The other units were not synthesized. `make synth` of the full design and `make pnr` of the large units were not run |
| Gathers read one row per column at a time, and narrow multi-column scans reach 0.8 beats a cycle | The scan engine issues one small read per gathered row |
| opw_rd.sv and opw_rd_scan.sv hold about 900 lines of logic each | Not yet split into smaller modules |
| The mutant rows of opw_merge, opw_sched and opw_wr do not run in CI | Their unit tests let M05 and M07 (staging pool choice), M16 and M20 (key count and retire match) and M25 and M29 (write response routing) survive, so each needs a new test first. The rows of the library, opw_bsort, opw_norm and opw_rd run in CI with every mutant killed except M18, which is waived as equivalent |
| Coverage and formal targets are not provided | They join CI once every unit runs at the top level |
| The opw_cmdq pipeline model takes about four minutes of the five allowed | Measured on a loaded machine by `make model` |
