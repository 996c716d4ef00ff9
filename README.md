# Opuwo-DBA

Opuwo-DBA is a relational sort, partition and join offload engine with 64
user-mode command queues, 16 jobs in flight, one 512-bit AXI4 master port, a
2 MiB scratchpad and AXI4-Lite registers. Its interface is specified in
doc/interface.rst.

## 1. Running the tests

Continuous integration runs the command below from the repository root.

    make lint test elab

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
