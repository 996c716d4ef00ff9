# Opuwo-DBA

Opuwo-DBA is a relational sort, partition and join offload engine. Host
software places 64-byte command packets in up to 64 user-mode ring queues in
host memory and rings a doorbell. The block fetches each packet once its header
shows hardware ownership, expands the command into passes, streams columnar
tables through the filter and the key normalizer into the sort, partition or
join engines, writes the result back and then writes a completion record that
software or a barrier packet waits on.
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
                               +---------------------+ opw_sched +------------------+
                               | descriptors, passes +-----------+ completions      |
                               v                                                     v
  AXI4 AR/R <-> +-------------+ columns +----------+ columns +----------+           |
                | opw_rd      |-------->| opw_filt |-------->| opw_norm |           |
                | control,    |         |  (masks) |<--------+----------+           |
                | scan,       |         +----+-----+ records                        |
                | refills,    |   survivors  |  route by pass                       |
                | chains,     |      +-------+--------+-------------+               |
                | reorder     |      v                v             v               |
                +-------------+  +-----------+  +----------+  +-----------+         |
                     ^  ^        | opw_bsort |  | opw_part |  | opw_hjoin |         |
                     |  |        +-----+-----+  +----+-----+  +-----+-----+         |
                     |  | refill   groups|         |bursts      |pairs, chains     |
                     |  +----------+-----v-----+   |            |                  |
                     |  chain      | opw_merge |   |            |                  |
                     +-------------+ merge0/1  |   |            |                  |
                                   +-----+-----+   |            |                  |
                 scratchpad ports        |records  v            v                  v
           +-------------------------+ +-v----------------------------------------------+
           | opw_spm 16 banks SECDED | | opw_wr  streams, burst client, chains, records |<-> AXI4 AW/W/B
           +-------------------------+ +------------------------------------------------+
```

opw_cmdq also reads packets and barrier signals through opw_rd and releases
headers and writes read indexes through opw_wr. Every engine has its own
scratchpad ports: opw_bsort one write port, each merge tree a read and a write
port, opw_part a read and a write port and opw_hjoin eight read ports and one
write port. opw_filt reads its program through the job-control read client of
opw_sched.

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
| Filter programs on SORT, PARTITION and both sides of a JOIN, with the program checks | test_sort_filter, test_filter_all_none_tree, test_filter_malformed, test_partition_filter, test_join_filter |
| PARTITION in radix and hash mode with p from 0 to 10, the region check with RESUME, write errors | test_partition_modes, test_partition_bits, test_partition_region_small, test_partition_one_bucket, test_partition_empty, test_partition_write_error |
| JOIN on chip of every join type for keys of up to 8 normalized bytes, with duplicates on both sides, empty sides, single rows and -0.0 matching +0.0 | test_join_duplicates, test_join_empty_sides, test_join_single_rows, test_join_float_zero |
| Performance counters, interrupt and error-log addresses of job errors | test_counters_irq, test_errlog_addresses |

## 3. Measured results

The figures below were measured in this tree. The targets are the customer's
and are not changed by the results. Each figure names the command that
measured it. A figure measured in a unit testbench without the memory latency
of the targets says so.

| Figure                                              | Target           | Measured                  | Measured by                                     |
|-----------------------------------------------------|------------------|---------------------------|-------------------------------------------------|
| Doorbell handshake to fetch ARVALID, idle queue     | 16 cycles or less | 9 cycles                 | `make test` (test_dispatch_idle)                |
| The same while two other queues run sorts           | 16 cycles or less | 9 cycles                 | `make test` (test_dispatch_under_load)          |
| Sort of 1 Mi 16-byte records, run generation        | 3.4 records a cycle | 3.37 records a cycle, measured before this tree's changes to opw_rd, opw_wr and opw_merge | `make -f dv/test.mk perf` (perf_sort_1m) |
| Same job, merge pass of 32 runs                     | 3.4 records a cycle | 3.66 records a cycle, measured as above | `make -f dv/test.mk perf` (perf_sort_1m) |
| Merge of 64-byte keys with tied 8-byte prefixes, 300 cycles of latency | 75 % of the write port (0.67 records a cycle) | 0.72 records a cycle | `make -C dv/unit/merge test` (perf_merge_64b_prefix8) |
| Bitonic run generator alone, 16-byte records        | 3.4 records a cycle | 3.96 records a cycle   | `make -C dv/unit/bsort test`                    |
| Join probe, 64 Ki build and 64 Ki probe tuples, 8-byte uniform keys, no memory latency | 2.5 probes a cycle | 1.71 probes a cycle | `make -C dv/unit/hjoin build`, then `build/hjoin/tb/Vtb_hjoin +perf_only +perf_full` |
| The same with Zipf-like probe keys                  | 1.5 probes a cycle | 2.20 probes a cycle      | the same run                                    |
| Filter, 16-byte records, no filter, one and two predicates | 4 rows a cycle | 3.94, 3.79 and 1.92 rows a cycle | `make -C dv/unit/filt test`            |
| Partitioner, 16-byte records, histogram and scatter passes, p = 10 | 4 records a cycle | 4.00 and 1.00 records a cycle | `make -C dv/unit/part test`        |
| Scan of one dense 8-byte column                     | 1 beat a cycle   | 0.92 beats a cycle        | `make -C dv/unit/rd`                            |
| Row-ID gather, 8-byte column, random and increasing row IDs | port-limited | 0.051 and 0.155 rows a cycle | `make -C dv/unit/rd`                     |
| Queue protocol model                                | no error         | no error, 2,402,267 states | `make model`                                   |
| opw_cmdq fetch pipeline model                       | no error within 5 minutes | no error, 7,826,279 states in 1,339 s on a loaded machine | `make model` |

All top-level performance runs use 300 cycles of read and write-response
latency and 5 percent random stalls on every channel. The top-level runs of
perf.list were not repeated after the changes of this tree. Synthesis and
layout results are in doc/implementation.rst.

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

Each line gives the issue and its reason. The tests named here run in `make
test` and are listed in dv/tests/known_issues.list.

| Issue | Reason |
|-------|--------|
| JOIN keys over 8 normalized bytes give wrong matches (test_join_types, test_join_nullable_key, test_join_probe_suspend, test_join_string_keys) | opw_hjoin stores, hashes and compares key bytes 0 to 7 only. The tuple store and full-key compare of longer keys are not built, and a nullable 8-byte key is 9 bytes |
| A JOIN whose build side is above the on-chip limit C ends with INVALID_DESCRIPTOR (test_join_chain_spill, test_join_chain_error, test_join_abort_chain_barrier, test_join_large_build) | The partitioned JOIN path of opw_sched (partition both sides, build and probe each partition, second level with fresh hash bits) is not built. The three chain tests use 13,108 build rows, one above C |
| test_join_build_same_bucket does not finish within its cycle watchdog | 300 equal build keys against 3,000 equal probe keys give 900,000 pairs, which need more than the 200,000 cycles of the test at one pair a cycle |
| Join probe at 1.71 probes a cycle on uniform keys against 2.5, measured in the unit testbench only | Chain walks, long keys and match-bit updates are handled one at a time, and the Bloom filter has 4 Ki bits. perf_join_probe and perf_join_probe_zipf have not been run at the top level |
| A job ended by a queue error can write its completion record before its output bursts have their B responses (test_random_mix_1 to 3) | Found by the random mix on seed 22, where a SORT ended with QUEUE_ERROR had its record written while its output bursts still awaited B. The cause has not been located. The random mix also did not finish within its time-out on a loaded machine |
| test_filter_kinds does not finish within its 400 s limit | Not yet located. Its long string predicates run at 0.34 rows a cycle in the unit testbench |
| The filter evaluates one predicate a cycle for four rows, so two predicates give 1.92 rows a cycle and 64-byte strings 0.34 | One evaluation pipeline is shared by the predicates of a pass |
| The partitioner scatters one record a cycle (4.00 in the histogram pass) | The scatter pass handles one record a cycle to its write-combining buffers |
| An error log entry is lost when a job error is followed by an error on its completion record write, and a filter program read error logs the last program address rather than that of the failing burst | The retire interface carries one status and one address, and the program read multiplexer keeps no queue of burst addresses |
| Run generation of the 1 Mi-record sort reached 3.37 records a cycle against 3.4 (perf_sort_1m) | The remaining loss has not been located. The merge pass of the same job met its target at 3.66. Neither figure was measured again after the changes of this tree |
| Sorted or low-cardinality input merges at about 1 record a cycle (perf_merge_skewed) | One leaf supplies one key code a cycle when a single leaf wins every round |
| Bitonic run generator below port rate for 32-byte slots (1.21 records a cycle) and all-equal 80-byte keys (0.11) | Keys over 8 bytes are sorted one group at a time through the tie-break rounds |
| A suspended SORT resumes by running the suspended pass again and skipping the records already emitted, and a JOIN by building and probing again | The continuation holds the emitted count only, not the per-leaf positions of a merge pass |
| Every SORT ends with SCRATCH_OVERFLOW in the layout configuration (256 KiB scratchpad) | Run generation needs 17 or 18 of the 32 scratchpad segments, and the reduced scratchpad has 4. The run size is not yet scaled to the scratchpad |
| Most units are over the 40,000-cell layout limit: opw_rd (258,993 cells), opw_merge_tree (203,601), opw_wr (192,501), opw_cmdq (148,552), opw_rd_scan (143,864), opw_sched (94,323), opw_part (65,947), opw_filt (57,208), and opw_merge, opw_norm, opw_bsort and opw_hjoin without a finished run | Flop-based index tables, queues and node buffers, and wide multiplexers. Only opw_csr, the scratchpad slices, opw_wr_stream and the library fit |
| Negative setup slack after synthesis in opw_rd (-2,708 ps), opw_filt (-603 ps), opw_part (-559 ps), opw_rd_scan (-365 ps), opw_sched (-166 ps), opw_cmdq (-79 ps) and opw_merge_tree (-26 ps) | The paths are listed in doc/implementation.rst. The full-size `make synth` has not been run |
| Gathers with random row IDs run at 0.051 rows a cycle | One burst per gathered row under the scan's cap of 20 read IDs, and one row-ID list read per 64-row tile |
| opw_sched.sv holds about 1,080 lines, and opw_rd.sv, opw_rd_scan.sv and opw_wr.sv about 700 each | The scheduler grew with the PARTITION and JOIN passes, and the DMA files were split from about 900 but not yet to 600 |
| The opw_cmdq pipeline model took 1,339 s, over the 5-minute limit of `make model` | The context read stage added for the RAM-based queue contexts grew the model by 16 percent. The run was made on a loaded machine |
| The mutant rows of opw_merge, opw_sched, opw_hjoin, opw_part and opw_filt do not run in CI | The merge rows did not finish within the 15-minute limit of a mutant run on a loaded machine. M21 of opw_sched survives its unit tests, and so do M31, M33, M34, M35 and M39 of the new units. The rows of the library, opw_bsort, opw_norm, opw_rd and opw_wr run in CI with every mutant killed except M18 and M25, which are waived as equivalent |
| ECC counters and the ECC interrupt causes are checked only to stay at zero at the top level | The specification gives no means to inject a scratchpad bit error |
| Coverage and formal targets are not provided | They join CI once every unit runs at the top level |
