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
opw_sched. The record scans of a partitioned JOIN carry records that are
already normalized, so opw_sched packs them and sends them past opw_norm.

## 2. Features that work today

The features below run end to end in the top-level tests (`make test`).

| Feature                                                   | Shown by                                  |
|-----------------------------------------------------------|-------------------------------------------|
| 64 ring queues, doorbells with the stale and over-range rules | test_doorbell_out_of_order, test_bad_doorbell |
| Ownership by header, back-off and re-fetch of INVALID slots | test_invalid_header_backoff             |
| Header release before the read-index write-back           | scoreboard on every test                  |
| Barrier bit, BARRIER_AND and BARRIER_OR, HELD after a suspension | test_barrier_and_or, test_barrier_after_suspend |
| Abort and the queue error state, also with SORT bursts or JOIN chain bursts in flight while barriers of other queues wait | test_queue_abort_with_barrier_waiting, test_sort_abort_barrier_bursts, test_join_abort_chain_barrier |
| A disable that meets an outstanding fetch, writes to the read-only queue words, and a barrier aborted while one of its signal reads is in flight | test_queue_disable_meets_fetch, test_queue_ro_word_writes, test_barrier_abort_signal_in_flight |
| A command packet waiting for the scheduler when its queue is aborted or enters the error state by a job error, a failed header release or a bad doorbell stays in the ring, and a later disable answers OKAY | test_abort_waiting_for_scheduler, test_abort_waiting_for_job_entry, test_job_error_stops_waiting_packet, test_bad_doorbell_stops_waiting_packet, test_release_error_stops_waiting_packet |
| Write errors and aborts that reach a PARTITION or SORT after its last write was issued, and write errors of later jobs on the same job entry | test_partition_late_write_error, test_partition_abort_after_reads |
| HELD changed only by a RESUME that completes OK, after an aborted RESUME, a refused continuation, an error on the continuation read and aborts during the control reads | test_held_resume_abort_retry, test_held_join_bad_pass_kind, test_held_resume_early_failure |
| SORT and JOIN on a string key column of 33 to 64 bytes followed by an integer key column | test_sort_join_string_int_keys |
| SORT of signed and unsigned integers, binary32, binary64 and strings, ascending and descending, nulls first or last | test_sort_* |
| Run generation and merge passes with the R1 write fence   | test_sort_multirun_fence                  |
| Suspend on a full output region and RESUME, also three times in one merge pass of all-equal keys | test_sort_suspend_resume, test_sort_suspend_merge, test_sort_merge_resume_equal |
| Descriptor checks, memory error responses                 | test_invalid_descriptor, test_memory_error |
| Reset alone, in mid-traffic and with an access in the first cycle after it | test_reset_idle, test_reset_mid_traffic, test_access_first_cycle_after_reset |
| Reset taken by every layout unit through its own reset pipeline and released in one cycle in every unit, and a job on the engines of an aborted job in the cycles after the abort | test_reset_idle, test_reset_mid_traffic, test_access_first_cycle_after_reset (each with a bound release check), test_abort_engine_reuse |
| Filter programs on SORT, PARTITION and both sides of an on-chip or partitioned JOIN, with the program checks and filters that reject every row | test_sort_filter, test_filter_all_none_tree, test_filter_malformed, test_partition_filter, test_join_filter, test_join_filter_partitioned, test_join_filter_rejects_all |
| Every filter operator on integers of every width, dates, binary32, binary64 and strings of 8 to 64 bytes, nullable columns, in-lists of 1, 2, 15 and 16 constants, rows rejected at the edges of a beat, and eight predicates under several tree shapes on every command | test_filter_unsigned_ops, test_filter_signed_ops, test_filter_float_string_ops, test_filter_in_lists, test_filter_beat_edges, test_filter_trees, test_filter_commands |
| PARTITION in radix and hash mode with p from 0 to 10, the region check with RESUME, write errors, empty and single-row inputs at p = 10, NaN, -0.0, +0.0 and nulls under every ordering | test_partition_modes, test_partition_bits, test_partition_region_small, test_partition_one_bucket, test_partition_empty, test_partition_write_error, test_partition_p10_empty_single, test_partition_float_special_orders |
| JOIN on chip of every join type, with keys of 4 to 68 normalized bytes confirmed by a full-key compare, nullable keys, duplicates on both sides, empty sides, single rows, -0.0 matching +0.0, and NaN and nulls under every ordering | test_join_nullable_key, test_join_string_keys, test_join_duplicates, test_join_empty_sides, test_join_single_rows, test_join_float_zero, test_join_build_same_bucket, test_join_float_special_orders |
| Partitioned JOIN of a build side above the on-chip limit, with a memory error on a partition read | test_join_chain_error, and test_join_large_build of `make -f dv/test.mk perf` |
| Partitioned JOIN of 13,108 equal 64-byte build keys, whose partition spills its chain into the scratch region | test_join_chain_spill |
| Every join type on a partition of one 64-byte key whose chain continues in the scratch region, chains of two keys whose lines alternate in memory, and an error response on a chain read | test_join_chain_inner, test_join_chain_left, test_join_chain_right, test_join_chain_semi, test_join_chain_anti, test_join_chain_interleave, test_join_chain_interleave_right, test_join_chain_read_error |
| Every join type on 4,096 equal build keys with matching and unmatched probe rows, where the chain of an 8-byte key continues in the scratch region and that of a 64-byte key stays on chip | test_join_equal_chain_u64, test_join_equal_chain_long |
| Partitioned right outer JOIN in which one partition holds 13,140 copies of a 60-byte key and chains the excess in the scratch region | test_join_partition_one_key |
| Inner and left outer JOIN with its chain in the scratch region, suspended four times and resumed, each completion checked against the model | test_join_chain_suspend_inner, test_join_chain_suspend_left |
| Abort of a JOIN during its build, its chain writes and its chain walk (21 chain bursts in flight), while a barrier of another queue waits on it and a third queue completes a JOIN and a SORT | test_join_abort_at_build, test_join_abort_at_chain_write, test_join_abort_at_chain_walk |
| Partitioned JOIN of 100,000 equal 8-byte build keys, with 21,043 chain lines in the scratch region | test_join_dup_key_chain_area of `make -f dv/test.mk perf` |
| RESUME of a SORT many times, after an abort of another queue, and with a corrupted continuation. A merge pass resumes every run at the position saved in the continuation, and saved positions past the end of a run are refused | test_sort_resume_chain, test_sort_resume_after_abort, test_resume_bad_continuation, test_sort_resume_leaf_traffic, test_resume_leaf_past_end |
| RESUME of a JOIN five times, of a partitioned JOIN in its second and last partition without reading its tables again, after an abort of another queue, and with corrupted partition fields in the continuation | test_join_resume_chain, test_join_resume_partitions, test_join_resume_after_abort, test_join_resume_bad_continuation |
| SORT, JOIN and PARTITION of 64-byte string keys that share prefixes of 8, 9, 32 and 63 bytes or are all equal, also with a merge pass suspended four times while another queue is aborted | test_sort_long_prefix, test_sort_long_equal, test_sort_long_merge_resume, test_join_long_prefix, test_partition_long_prefix, test_random_mix_7 |
| SORT of 64-byte keys whose groups of 16 mix tied and distinct 8-byte prefixes over three runs, in both directions, and JOIN of long keys confirmed after a match of their 64-bit hash fingerprint, with build keys of equal hash | test_sort_long_mixed_prefix, test_join_long_fingerprint_twins |
| All 64 queues and 16 jobs in flight at once, with barriers of one to five signals and every fence scope, and a doorbell served within 16 cycles while a random gather holds its read IDs | test_all_queues_in_flight, test_dispatch_under_gather |
| Random mix of SORT, PARTITION, JOIN, barriers, RESUME, errors and aborts over many queues | test_random_mix_1 to test_random_mix_7, test_random_mix_suspend_abort |
| Performance counters, interrupt and error-log addresses of job errors, a job error followed by an error on its completion record write, and the address of a failing filter program burst | test_counters_irq, test_errlog_addresses, test_errlog_job_and_record, test_errlog_program_burst |
| SECDED correction and uncorrectable errors in the scratchpad | test_ecc_corrected, test_ecc_uncorrectable |

## 3. Measured results

The figures below were measured in this tree. The targets are the customer's
and are not changed by the results. Each figure names the command that
measured it. A figure measured in a unit testbench without the memory latency
of the targets says so.

| Figure                                              | Target           | Measured                  | Measured by                                     |
|-----------------------------------------------------|------------------|---------------------------|-------------------------------------------------|
| Doorbell handshake to fetch ARVALID, idle queue     | 16 cycles or less | 9 cycles                 | `make test` (test_dispatch_idle)                |
| The same while two other queues run sorts           | 16 cycles or less | 9 cycles                 | `make test` (test_dispatch_under_load)          |
| Sort of 1 Mi 16-byte records, run generation        | 3.4 records a cycle | 3.38 records a cycle (310,443 cycles) | `make -f dv/test.mk perf` (perf_sort_1m) |
| Same job, merge pass of 32 runs                     | 3.4 records a cycle | 3.67 records a cycle | `make -f dv/test.mk perf` (perf_sort_1m) |
| Sort of 196,608 records with 64-byte string keys (32 runs of 6,144), merge pass | 75 % of the write port | 82.6 % of the write port (267,706 cycles), on the tree of the long-key change | `make -f dv/test.mk perf` (perf_sort_long_keys) |
| Same job, run generation                            | 75 % of the write port | 49.1 % of the write port (0.44 records a cycle, 450,041 cycles; 0.17 before), on the tree of the long-key change | `make -f dv/test.mk perf` (perf_sort_long_keys) |
| Sort of sorted input, run generation and merge pass | 3.4 records a cycle | 3.39 and 3.65 records a cycle (309,119 and 287,422 cycles) | `make -f dv/test.mk perf` (perf_merge_skewed) |
| Merge of sorted, reverse-sorted and all-equal 16-byte records, 300 cycles of latency | 3.4 records a cycle | 3.64, 3.65 and 3.65 records a cycle | `make -C dv/unit/merge test` (perf_merge_sorted, perf_merge_reverse, perf_merge_equal) |
| Merge of random 16-byte records, and of four key values | 3.4 records a cycle | 3.70 and 0.81 records a cycle | `make -C dv/unit/merge test` (perf_merge_16b, perf_merge_few_keys) |
| Merge of 64-byte keys with tied 8-byte prefixes, sorted 64-byte keys and all-equal 64-byte keys | 75 % of the write port (0.67 records a cycle) | 0.74, 0.67 and 0.67 records a cycle | `make -C dv/unit/merge test` (perf_merge_64b_prefix8, perf_merge_64b_sorted, perf_merge_64b_equal) |
| Bitonic run generator alone, 16-byte records        | 3.4 records a cycle | 3.96 records a cycle   | `make -C dv/unit/bsort test` (test_bsort_rate)  |
| Bitonic run generator alone, 32-byte slots, and 64-byte keys that are random, all equal, mixed in prefix and share 32 bytes | 75 % of the write port for 64-byte keys (0.67 records a cycle) | 1.81, then 0.76, 0.39, 0.39 and 0.44 records a cycle | `make -C dv/unit/bsort test` (test_bsort_rate_k64_mixed, test_bsort_rate_k64_prefix32 and the slot-size rates) |
| The same with 3 % of scratchpad writes refused, alone and paced by a merge0 model | 3.4 records a cycle | 3.86 and 3.74 records a cycle | `make -C dv/unit/bsort test` (test_bsort_rate_refusals, test_bsort_rate_merge0_paced) |
| Join probe phase, 262,144 probes, 8-byte uniform keys | 2.5 probes a cycle | 2.87 probes a cycle (91,405 cycles) | `make -f dv/test.mk perf` (perf_join_probe) |
| The same with Zipf-like probe keys                  | 1.5 probes a cycle | 3.02 probes a cycle (86,926 cycles) | `make -f dv/test.mk perf` (perf_join_probe_zipf) |
| Join probe, 8,192 probes of 8-byte keys, uniform and Zipf-like | 2.5 and 1.5 probes a cycle | 2.38 and 2.95 probes a cycle (3,436 and 2,778 cycles) | `make -C dv/unit/hjoin test` (rate_uniform_small, rate_zipf_small) |
| Join probe, 64 Ki build and 256 Ki probe rows of 64-byte keys that share their first 16 bytes | 0.5 probes a cycle | 0.65 probes a cycle over the probe passes (401,401 cycles), on the tree of the fingerprint change | `make -f dv/test.mk perf` (perf_join_probe_long_prefix) |
| Join probe, 8,192 64-byte keys that share their first 16 bytes | 0.5 probes a cycle | 0.65 probes a cycle (12,582 cycles, 0.12 before) | `make -C dv/unit/hjoin test` (rate_long_64_prefix_16) |
| Filter, 16-byte records, one to eight predicates on one column | 4 rows a cycle | 3.90 rows a cycle for each count | `make -C dv/unit/filt test` |
| Filter, two predicates on the key and another column, and eight predicates on the key and seven 1-byte columns | 4 rows a cycle | 3.86 and 3.84 rows a cycle | `make -C dv/unit/filt test` |
| Filter, compare on a 64-byte string column beside an 8-byte key | 0.9 rows a cycle | 0.87 rows a cycle (0.49 before), where the test's own scan allows 0.889 | `make -C dv/unit/filt test` (rate_string64) |
| The same at the top level, LT on a 64-byte string key | 0.9 rows a cycle | 0.788 rows a cycle (0.170 before the filter change) | `make test` (test_filter_long_string_rate) |
| Partitioner, 16-byte records, histogram and scatter passes, p = 1 to 10 | 3.6 records a cycle for the scatter | histogram 4.00, scatter 3.67 to 4.00 (3.85 at p = 10, 3.73 at p = 6, 4.00 at p = 1, skewed keys 3.69 at p = 10) | `make -C dv/unit/part test` |
| Partition scatter of 1 Mi 16-byte records, hash mode, p = 1 and p = 10 | 3.6 records a cycle | 3.71 and 3.35 records a cycle (282,731 and 312,839 cycles), on the tree of the scatter change | `make -f dv/test.mk perf` (perf_partition_p1, perf_partition_p10) |
| Scan of one dense 8-byte column, and of two 1-byte columns | 1 beat a cycle   | 0.92 and 0.91 beats a cycle | `make -C dv/unit/rd`                   |
| Row-ID gather, 8-byte column, random and increasing row IDs, 300 cycles of latency | 0.18 rows a cycle for random row IDs | 0.174 and 0.587 rows a cycle (0.063 before for random row IDs) | `make -C dv/unit/rd run` (perf_rd_gather_rate) |
| Ordered gather of every row of one 8-byte column against the scan of that column, 32,768 rows | within 10 % of the scan | 0.708 against 6.593 rows a cycle | `make -C dv/unit/rd run` (perf_rd_gather_rate) |
| Doorbell handshake to fetch ARVALID while a random gather holds up to 56 bulk reads and barriers poll two signals | 16 cycles or less | 9 cycles over 8 doorbells | `make test` (test_dispatch_under_gather) |
| Row-ID gather SORT and narrow 8-column scan at the top level | port-limited | 0.050 and 1.745 rows a cycle | `make -f dv/test.mk perf` (perf_scan_rates) |
| Chain line writes, 1,000 lines at consecutive addresses, 300 cycles of write-response latency | none stated | 0.595 lines a cycle (63 bursts) | `make -C dv/unit/wr run` (test_wr_chain_bursts) |
| Layout of opw_cmdq_fetch (26,380 cells) at the layout configuration, on the tree before the reset pipelines | routed, no DRC violation, no negative slack | routed, 0 router DRC violations, WC setup +296.9 ps and hold +15.8 ps, BC setup +713.8 ps and hold +15.1 ps | `make pnr UNIT=opw_cmdq_fetch`, `make layout-table` |
| Layout of opw_cmdq_barrier (21,105 cells) at the layout configuration, with the split port budgets | routed, no DRC violation, no negative slack | routed, 0 router DRC violations, WC setup -523.0 ps and hold +11.6 ps, BC setup -271.9 ps and hold +7.8 ps | `make pnr UNIT=opw_cmdq_barrier`, `make layout-table` |
| Layout of opw_cmdq_core (28,647 cells) at the layout configuration | routed, no DRC violation, no negative slack | routed, 0 router DRC violations, WC setup -876.0 ps and hold -7.4 ps, BC setup -470.5 ps and hold -86.8 ps | `make pnr UNIT=opw_cmdq_core`, `make layout-table` |
| Partitioned JOIN of 100,000 equal 8-byte build keys, 21,043 memory chain lines | none stated | ends after about 315,000 cycles (3 ms at the testbench's 10 ns clock, against about 600,000 with single-line chain writes) | `make -f dv/test.mk perf` (test_join_dup_key_chain_area) |
| Memory chain walk of one key, six probes of 996 memory lines, 300 cycles of latency | none stated | 0.703 lines a cycle | `make -C dv/unit/hjoin test` (memory_chain_rate) |
| Queue protocol model                                | no error         | no error, 2,402,267 states | `make model`                                   |
| opw_cmdq fetch pipeline model                       | no error within 5 minutes | no error, 9,719,387 states in 247 s at a load average of 7 to 11 | `make model` |

All top-level performance runs use 300 cycles of read and write-response
latency and 5 percent random stalls on every channel. perf_sort_1m,
perf_merge_skewed, perf_join_probe and perf_join_probe_zipf were run on this
tree, and so were perf_sort_long_keys, test_sort_multilevel,
test_join_large_build and test_join_dup_key_chain_area. perf_sort_long_keys
gives the same cycle counts as before the area gate of the run generator's
writer (doc/implementation.rst, section 5.6). perf_scan_rates was
run before the changes to opw_rd and opw_hjoin of this tree and has not been
repeated. The unit testbench figures were measured on this tree, and the
dispatch figures by `make test` on this tree. Synthesis and layout results are
in doc/implementation.rst.

## 4. Running the tests

Continuous integration runs the command below from the repository root. Lint,
the tests and elaboration are independent, so they run side by side, and each
prints its output when it ends. The proofs and the mutant rows follow on their
own, because with the mutant testbench builds beside the top-level build and
elaboration the machine ran out of memory.

    make -j3 -O lint test elab && make formal && make mutants

`make test` builds the top-level Verilator model once, generates the test tables
with NumPy, and runs every test of dv/tests/tests.list and every unit testbench
under dv/unit/ in one pool, the tests with the longest time limits first. It
prints one line per test in list order and closes with a line of the form
`N passed, N failed`. A failed test that is listed in dv/tests/known_issues.list
is reported as KNOWN, and does not fail the target, only when it ran to its
verdict without a scoreboard error or an assertion and every FAIL line it
printed matches the pattern of its entry, which names the rate check and its
figure. Any other failure of a listed test fails the target. A missing tool or
file, a crash or a time-out counts as a failure.

Every Verilator build of the make targets goes through ccache when it is
installed, with its cache in build/ccache. The unit testbenches are built
without Verilator's output groups, so a mutant copy recompiles only the
generated files that its fault changes.

The other test targets are listed below.

| Command                                   | Runs                                                   |
|-------------------------------------------|--------------------------------------------------------|
| `make -f dv/test.mk perf`                 | Performance runs and long tests of dv/tests/perf.list  |
| `make formal`                             | SymbiYosys proofs of dv/formal and the same properties as SVA under Verilator |
| `make coverage`                           | Functional coverage of dv/tests/tests.list (`JOBS=`, `LIST=`), outside CI |
| `make layout-table`                       | The results of every finished layout run as one table  |
| `make -f dv/test.mk sim`                  | Builds the simulator only (build/verif/obj)            |
| `build/verif/obj/Vopw_tb_top +test=NAME`  | One test; `+seed=`, `+stall=`, `+rd_latency=`, `+timeout=` and `+trace_axi` change the run, `+progress=N` prints the AXI traffic every N cycles, and `+idle=N` fails a run whose AXI port is quiet for N cycles |

The testbench (dv/tb) drives opw_top through an AXI4-Lite host model and an
AXI4 memory model with 300 cycles of latency, 5 percent random stalls on every
channel, out-of-order responses across IDs, PASID translation and error
injection by address range. Expected results come from the C reference model
in dv/model, which executes the same packets against its own memory image.
The scoreboard compares memory at every completion record and again at the end
of each test. Logs are written to build/verif/logs.

`make model` runs the two Murphi models with rumur outside CI, `make mutants`
runs every planted fault of dv/mutants/table.tsv with the rules of
dv/mutants/README.rst, and `make synth` and `make pnr UNIT=<module>` run the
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
test` or in the perf list and are listed in dv/tests/known_issues.list.

| Issue | Reason |
|-------|--------|
| A column beat of a killed job that reached the filter's column queue after the kill had ended would stay at its head and block the next pass | opw_filt_route drops beats of a job while its kill is seen and never flushes the queue. Whether the scan can deliver a beat that late was not settled, and no test aborts a job during its program load with scan beats in flight and then starts a job on the same engines |
| The layout of opw_cmdq_core fails setup by -876.0 ps at the slow corner and -470.5 ps at the fast corner, and hold by -7.4 ps and -86.8 ps (`make pnr UNIT=opw_cmdq_core`, routed, 0 router DRC violations, 28,647 cells) | The setup misses run from input port to output port (hold_ok_i through the launch pick to launch_pick_queue_o), which the split budgets give no time. The hold misses run from buffer_write_data_i to the write-data pins of the packet-buffer macros, and reset recovery into the error-log arbiter fails by -273.0 ps. Its global route leaves overflow beside the macro columns, so the timing repair and the antenna repair of the global route step are skipped for this unit (Opuwo-DBA Implementation, section 4.2) |
| The layout of opw_cmdq_barrier with the split port budgets fails setup by -523.0 ps at the slow corner and -271.9 ps at the fast corner | The path runs from state_i through the abort check of the signal read at the flight head to fail_valid_o, from input port to output port, which the budgets give no time. A register at the output or the input of that path would move the barrier outcome by a cycle and was not built (Opuwo-DBA Implementation, section 4.2) |
| A read error that is reported after a job's last pass ended has not been checked for the race that write errors had | The scheduler now waits for the write port to show the job idle, with its error report taken, before it builds the record. The read path was not reviewed for a report that arrives later than the last read data |
| The Murphi pipeline model of opw_cmdq leaves out the block enable (CTRL.ENABLE), so the recall of every queue's waiting packet while it is clear is checked only by the unit case enable_clear_recalls_launch | One more free input in every state would multiply a state space that already takes most of the 5-minute limit of `make model` (Opuwo-DBA Model Checking, section 3.4) |
| test_join_dup_key_chain_area (100,000 copies of one key) stays in the perf list. It ends OK after about 315,000 cycles (3 ms of simulated time), which took 124 s of wall time on this tree beside three other runs, 136 s on a quiet slot of a loaded machine, and more than 410 s under the full load of that machine | Its simulation takes about 135 s of processor time, and a wall limit in `make test` would fail it whenever the machine is busy |
| A memory chain walk of one key reaches 0.711 lines a cycle in the hash-join unit testbench, not the port rate (0.703 before chain walks of short keys were deferred) | Each probe of the key reads the whole memory chain again and waits one read latency for its first line |
| Join probe at 2.38 probes a cycle in the 8,192-probe run of the hash-join unit testbench against 2.5 (the top level gives 2.87 with perf_join_probe), and 0.04 probes a cycle for 9-byte nullable keys with about eight duplicates for each probe (rate_long_9_nullable, 103,955 cycles) | One walker takes one chain walk at a time, about 10.6 cycles each, and it is busy for 2,453 of the 3,436 cycles of the uniform run. Groups wait for 1,098 cycles at the limit of 48 probes behind a walk that has not ended (Opuwo-DBA Implementation, section 5.10.2). The keys of rate_long_9_nullable take 256 values, so every probe meets its duplicates and checks them one full-key compare at a time |
| Chain matches leave at up to three pairs a beat, and right outer joins and long keys at one | Pairs of different chain lines are not packed into one beat |
| perf_partition_p10 scatters 3.35 records a cycle against 3.6 (perf_partition_p1 gives 3.71) | At p = 10 the scheduler's staging area gives each partition one 1 KiB burst, so the ring has no second burst and a partition's next line likely waits for the read of its flush behind up to 31 others. The unit case with one burst a partition gives 3.37. The cause has not been counted at the top level |
| A compare on a 64-byte string column reaches 0.87 rows a cycle in rate_string64 against 0.9, and test_filter_long_string_rate reaches 0.788 rows a cycle at the top level (0.170 before the filter change). IN and RANGE predicates on strings over 8 bytes, and beats that hold several long values, still compare 8 bytes a cycle | Each 64-row tile of rate_string64 carries 72 beats, so the test allows at most 0.889. Only a compare on a beat of one long value takes the whole value in one cycle, because RANGE would need a slot select for each lane to reach its second constant |
| Run generation of the 1 Mi-record sort reaches 3.38 records a cycle against 3.4 (perf_sort_1m, 310,443 cycles), and sorted input 3.39 (perf_merge_skewed, 309,119 cycles) | The stage monitor of the testbench (`+stage_counts`) shows that every stall of the group writer is a lost input cycle: 38,884 writer stalls against 38,853 refused input cycles in perf_merge_skewed. The writer waits 31,333 cycles for merge0 to free an area half, while merge0 waits 32,542 cycles for the token of the next half, so the two halves form a loop of about 295 cycles a half against 256. Bank refusals of the writer come second with 7,551 cycles, and the root of merge0 is busy 257 cycles a half (Opuwo-DBA Implementation, section 5.6.2). A change that frees each group's area as soon as its leaf is fetched, or bank-disjoint halves, was not built. An earlier trial with a third group area also gave 3.38 |
| Merge of four key values at 0.81 records a cycle in the merge unit testbench | Few-key input changes leaf often |
| Run generation of 64-byte keys that tie in their 8-byte prefix in every group reaches 0.44 records a cycle, 49.1 % of the write port against 75 % (perf_sort_long_keys, whose keys share their first 32 bytes), and all-equal 64-byte keys 0.39 in the bsort unit testbench | Groups whose prefixes are all distinct now pass the network at full rate, but the tie-break rounds share the one read port of the lane store with the group writer and take one group at a time (Opuwo-DBA Implementation, section 5.6.1). Random 64-byte keys lost about 2 % because the low half of a long group waits for its high half |
| A JOIN resumes by building the hash table of its partition again and probing that partition (or the whole probe side of an on-chip JOIN) from its first record, dropping the records it had already emitted, and a SORT suspended in run generation generates its run again | The join output stream counts records but carries no probe position, so the probe cannot start at the probe row of the first record not written. Only a merge pass saves the position of every run in its continuation |
| A SORT of 80-byte slots ends with SCRATCH_OVERFLOW in the layout configuration (256 KiB scratchpad) | B of section 10.1 is 0 for that slot size. Smaller slots sort runs of 1,024 to 4,096 records |
| The filter comes to about 239,800 cells (`make synth-unit` of opw_filt_front at 36,605 cells, opw_filt_route at 14,877 and eight opw_filt_eval at 23,534 each) against the architecture's 90,000 | Eight predicates of four lanes compare each value with sixteen 64-bit constants held in flops in every evaluator. The beat was not moved into the front end with four operand lanes for each predicate, because the lane shift is needed once for each column evaluated at the same time, so one store moves those cells rather than removing them (Opuwo-DBA Implementation, section 5.7) |
| Under the split port budgets (Opuwo-DBA Implementation, section 3.1) 22 of the 27 layout units synthesized with them fail setup (`make synth-unit`, with `make sweep` on 19 of them), 19 of them on a path from an input port to an output port, the worst by -941.9 ps (opw_hjoin_build_slot). Every opw_cmdq, opw_sched and opw_wr unit changed for the queue and completion rules is among them (opw_cmdq_state -829.7 ps, opw_wr_port -807.8 ps). The other layout units have not been synthesized with the split budgets. opw_hjoin_build_slot also came to 41,058 cells with them, over the 40,000 cells of a layout unit. The pool pop from the fetch pick into the refill lists does not close in one cycle across the merge units (-201.2 ps or worse, summed from the unit netlists under the earlier budgets). A register there lowered perf_merge_few_keys from 0.80 to 0.78 records a cycle and was taken out again. The wrappers opw_rd (-2,621.4 ps), opw_rd_scan (-921.6 ps) and opw_wr (-88.5 ps) failed in runs with the hierarchy kept, before their splits, and have not been run again as a whole | The paths are listed in Opuwo-DBA Implementation, section 4.1.3. The filter front, the record-scan packer and the normalizer tile meet the budgets. opw_part_scatter as a whole met setup at +368.6 ps under the earlier budgets, with the flush registered at the port |
| The hash-join build is slower since its split into three layout units: 103,735 cycles for the 64 Ki build tuples of perf_join_probe against 98,455 before (the probe phase was 140,337 cycles then, and the build is 103,730 cycles of the 195,135 of the job with the deferred chain walks), and 12,970 and 12,749 cycles for the 8,192-key builds of the unit testbench against 11,893 and 12,433 | The slot choice now takes three pipeline stages, and a bucket line that is still in the stages is forwarded to the choice. Where the added cycles go has not been counted. The unit testbench figures alone did not show it, because the keys of those cases depend on the length of the earlier tests, but the top-level run builds the same keys before and after |
| opw_hjoin as a whole has no synthesis figure | The whole join stopped in ABC after 25 minutes. The rows of the wrappers opw_rd, opw_rd_scan, opw_wr, opw_merge_root, opw_hjoin_probe_emit and opw_hjoin_probe_confirm in the synthesis table predate their splits |
| The full-size design fails setup at 533 MHz by -828.6 ps at the slow corner after synthesis (`make synth` on a tree that differed from this one in the filter, opw_sched_plan, opw_sched_table and opw_wr_port), with a total of -48,526,664 ps, and its fast-corner hold is -12.0 ps at a register-file pin before clock tree synthesis | The worst path crosses the hash join, the scratchpad and the partitioner through glue of the opw_hjoin and opw_spm wrappers, so the grant of a scratchpad request is formed in the cycle of another client's request (Opuwo-DBA Implementation, section 4.1.1). Logic in wrappers is in no layout unit and no unit budget covers it. The flushes inside the filter, normalizer, partitioner, hash join and scan are not registered: registering the normalizer flush broke the record alignment that opw_norm_tile asserts in two abort tests, and the others were not reviewed cycle by cycle |
| The bank slice opw_spm_bank is not routed | It now has one request and one response port (1,069 pins, 6,049 cells and 32 macros, +583.8 ps in `make synth-unit`), with the bank arbiters in opw_spm_request. Its eighth layout run placed it with little congestion and stopped in clock tree synthesis, where hold repair at the write-data pins of the macros, now reached from the slice's input pins, hit its buffer limit at -43.1 ps (Opuwo-DBA Implementation, section 4.2). A register of the request beside the macros would fix it and was not built in time |
| A random row-ID gather reaches 0.174 rows a cycle against 0.18, and an ordered gather of every row 0.708 rows a cycle against 6.593 for the scan of the same column, far outside 10 % | Each read ID is held about 305 cycles, and the row-ID list reads take 3 % of the bursts, which caps 56 IDs near 0.178 before the start and drain of the run. The gather forms one row address and one chunk a cycle, and a change of line adds a chunk, so an ordered gather is bound by rows, not beats. Folding up to eight consecutive row IDs into one chunk was not built |
| opw_sched_seq.sv holds 687 lines, of which about 100 are its port list | The sequencer state machine was kept in one file after its context RAM, descriptor stage and JOIN steps moved out |
| `duplicates` still lists 31 pairs in rtl/hjoin, mostly port lists, stability assertions and instance blocks | The remaining pairs were not reworked |
| The opw_cmdq pipeline model takes 195 s of the 5-minute limit of `make model` at a load average of 4 to 10 (9,724,561 states), and runs of earlier versions at load averages of 18 to 40 took up to 1,339 s | The model holds the context read stage of the RAM-based queue contexts, the held register requests, the job error, round-robin arbitration, the recall from the launch stages and the disable of an active queue (Opuwo-DBA Model Checking, section 4) |
| opw_spm_return takes the responses of every bank (8,821 pins), and opw_spm_request has 3,367 pins. Neither has been through layout | The response side was not split like the request side |
| The layout units take the block reset on a port named rst_sync_ni and drive a local rst_ni from their reset pipeline, against the house rule that the reset port is rst_ni | It kept the change to the port and one instance in every unit (Opuwo-DBA Implementation, section 5.12) |
| The unit testbenches of opw_rd, opw_wr, opw_cmdq and opw_spm were adapted to the reset pipelines and the registered kill: their first access waits for the pipelines to release, a kill stops a job's data one cycle after it is first seen, and the scratchpad testbench does not check its outputs at the first clock edge of a reset | A reset pipeline that starts low in simulation gives its unit no reset edge, so the flops of the unit take their reset value at the first clock edge rather than at time zero. The top-level tests were not changed |
| A chain walk of a long key holds up emission for about 18 cycles, so the long-key probe reaches 0.65 probes a cycle against the 0.8 that full input beats allow | The walk waits for one full-key compare result at a time |
| Mutant M34 of opw_hjoin is waived as equivalent on an argument, not proved, and M31 and M35 are killed only by testbench checks of internal flags during reset | A dsec proof of M34 needs opw_hjoin_probe, and the RAM cut of dv/mutants/prove leaves read data of its walk row buffer undriven there, so the proof could not be run. The faults of M31 and M35 cannot be seen at the ports of their units, and their proofs were not decided (dv/mutants/README.rst, section 4) |
| Mutant rows M56 (opw_sched_rdmux) and M58 (opw_bsort_in) survive their unit testbenches and are listed as known survivors | Both set a flag high out of reset. dsec shows each fault visible at the ports of its module, and no directed check of the first cycles after reset has been written (dv/mutants/survivors.tsv) |
| `.ci/run` needs more than the aim of 60 minutes on 2 cores | `.ci/run` on a clean clone of this tree at its last RTL change took 29 minutes on 8 cores beside a layout run: 1,171 s for `make -j3 -O lint test elab` (146 passed, 0 failed, 1 known issue), 142 s for `make formal` (11 passed) and 396 s for `make mutants` (57 rows), with 8,484 s of user time in all, so 2 idle cores would need at least 71 minutes. It was not run on 2 cores. The top-level tests take most of the time |
| `make formal` proves the FIFO, the round-robin arbiter, SECDED, the ownership check of opw_cmdq (one and two queues) and the release fence of opw_wr_port (burst client and completion source, with the stream and control clients tied idle). The merge refill credit and the order of the read reorder buffer have no proof. `make coverage` (functional coverage) is built into the testbench but has never completed a run, so no bin figure exists, and there is no code coverage target | The refill credit proof on opw_merge_refill_issue was undecided after 300 s at the fixed 32 leaves, and the reorder proof was not written. The coverage build did not finish on a machine loaded with other builds |
