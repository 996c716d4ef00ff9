.. =============================================================================
.. implementation.rst : Opuwo-DBA synthesis and layout
.. =============================================================================

##############################
Opuwo-DBA Implementation
##############################

=====================
1. Flow
=====================

Opuwo-DBA is implemented with the stock OpenROAD flow scripts (ORFS) on the
ASAP7 platform, at one clock of 533 MHz (1876 ps). The flow is not copied into
the repository. ``FLOW_HOME`` must point to the ``flow`` folder of an ORFS
installation that contains the asap7 platform, and the make targets stop with
an error when it is not set. Yosys reads the SystemVerilog through the slang
frontend, so the RTL is elaborated exactly as the lint build sees it, with
``SYNTHESIS`` and ``OPW_ASAP7_MACROS`` defined and assertions ignored.

The design is taken through the flow in two ways. The full-size ``opw_top`` with
``OpwDefaultCfg`` is synthesized and timed at the end of synthesis. Layout is
run unit by unit with ``OpwLayoutCfg``, in which the scratchpad is reduced to
256 KiB, because the whole block is far beyond the 40,000 cells that one layout
run can hold on a 24 GB machine. Every run uses the one configuration file
``syn/config.mk`` and the one constraint file ``syn/constraint.sdc``.

The targets are defined in ``syn/syn.mk`` and are listed in the table below.
The top Makefile calls the first and third as ``make synth`` and ``make pnr``.

==========================  ============  ==============  =========================================
Target                      Design        Configuration   Result
==========================  ============  ==============  =========================================
``synth``                   opw_top       default         Netlist, cells, area, worst slacks
``synth-unit UNIT=<name>``  one unit      layout          Netlist, cells, area, worst slacks
``pnr UNIT=<name>``         one unit      layout          Routed database, router DRC, final STA
``clean-unit UNIT=<name>``  one unit      layout          Removes the unit's work folder
==========================  ============  ==============  =========================================

Each run works in its own folder ``build/syn/<unit>_<configuration>``. After the
ORFS stages, ``syn/report.tcl`` writes ``synth_summary.txt`` or
``final_summary.txt`` in that folder. The summary holds the standard cell count
and area, the macro count and area, and for each corner the worst setup and hold
slack with the path's logic depth, start point and end point, followed by the
full worst setup path at the slow corner. After routing the timing is taken
from the extracted parasitics with propagated clocks. Before placement no wire
load is applied, so the post-synthesis slack is optimistic by the wire delay.

The source files of a unit are found by name. ``opw_<unit>`` and every module
named ``opw_<unit>_*`` read the package and the library (``rtl/opw_lib.f``),
every file in ``rtl/<unit>`` and a wrapper ``syn/wrappers/<module>.sv`` if one
exists. The full design reads ``rtl/opw.f``, leaving out the macro simulation
models in ``rtl/lib/macros``. The layout configuration is applied to the top
module as a parameter override (``Cfg = opw_pkg::OpwLayoutCfg``), so no
wrapper is needed for that. The wrapper ``opw_lib_layout`` places the common
library parts (FIFO on register-file macros, round-robin arbiter, SEC-DED
encoder and decoder around a 2048x39 RAM macro, reset synchronizer) in one
small unit that proves the flow end to end.

=====================
2. Configuration
=====================

The settings that differ from the ORFS defaults are listed in the table below.

===================================  ========================================  =================================================
Variable                             Value                                     Reason
===================================  ========================================  =================================================
``SYNTH_HDL_FRONTEND``               ``slang``                                 SystemVerilog packages, structs and type parameters
``SYNTH_ARGS``                       ``-noabc``                                Logic is mapped once, by the ABC step of ORFS
``VERILOG_DEFINES``                  ``-D OPW_ASAP7_MACROS``                   RAM wrappers map arrays over 4,096 bits to macros
``VERILOG_TOP_PARAMS``               ``Cfg opw_pkg::OpwLayoutCfg``             Layout size (``OpwDefaultCfg`` for ``synth``)
``ADDER_MAP_FILE``                   empty                                     Adders are mapped by ABC with the other logic
``ADDITIONAL_LEFS``, ``_LIBS``       every fakeram7 and fakeregfile macro      The RAM wrappers may pick any of them
``CORNER``, ``CORNERS``              ``WC``, ``WC BC``                         Slow corner for optimization, both for sign-off
``WC_LIB_FILES``, ``BC_LIB_FILES``   corner libraries and the macro libraries  Macros are timed at both corners
``MACRO_PLACE_HALO``                 ``2 2``                                   Macro spacing in um
``GDS_ALLOW_EMPTY``                  ``fake.*``                                The macros have no layout
``CORE_UTILIZATION``                 40 (12 for ``opw_lib_layout``)            The 167 um tall 2048x39 macro sets the core size
``PLACE_DENSITY``                    0.60                                      Platform default
``NUM_CORES``                        ``nproc``, at most 3                      The machine is shared with other builds
``PRE_CTS_TCL``                      ``syn/reset_timing.tcl``                  Restores reset recovery checks after placement
===================================  ========================================  =================================================

The flow refuses an inferred memory over 4,096 bits, so every such array must
reach synthesis as macros through ``opw_ram_sp`` or ``opw_ram_1r1w``.

=====================
3. Constraints
=====================

3.1 Clock and ports
-------------------

The clock ``core_clock`` is defined on ``clk_i`` with a period of 1876 ps, a
setup uncertainty of 50 ps and a hold uncertainty of 10 ps. Every other port
has its own minimum and maximum delay, given in the table below. A unit's
ports face flops in the neighbouring unit, which take the other 80 percent of
the cycle. Inputs are driven by ``BUFx2_ASAP7_75t_R`` and every output carries
4 fF.

==============  ===========  ===========
Delay           Maximum      Minimum
==============  ===========  ===========
Input delay     375.2 ps     40 ps
Output delay    375.2 ps     0 ps
==============  ===========  ===========

The port delays are given relative to the clock pin of one flop of the unit
(``-reference_pin``), not to ``clk_i``. Before clock tree synthesis the two are
the same. After it the port delays include the insertion delay that a flop of
the neighbouring unit sees, about 130 ps at the fast corner and 210 ps at the
slow corner for the library unit. Taken from ``clk_i``, every input that
reaches a flop or a macro directly failed hold by that whole delay, and the
hold repair ran out of buffers.

3.2 Exceptions
--------------

Every exception of the constraint file and its reason is listed in the table
below. No other path is relaxed, and a failing path is fixed in the RTL.

======================================================  ==============================  ==========================================================
Exception                                               Where                           Reason
======================================================  ==============================  ==========================================================
``set_false_path -from rst_ni``                         ``opw_top`` only                The port reaches only the two flops of ``opw_rst_sync``,
                                                                                        whose second stage absorbs a release that misses recovery.
``set_false_path -to [all_registers -async_pins]``      synthesis to placement          The reset tree is not buffered before placement, so its
                                                                                        recovery and removal slacks mean nothing until then.
======================================================  ==============================  ==========================================================

The second exception is removed by ``syn/reset_timing.tcl`` at the start of
clock tree synthesis, so recovery and removal are timed and repaired from then
on, and the final report includes them. Inside a unit ``rst_ni`` comes from the
synchronizer in ``opw_top`` and is timed like any other input. Before placement
the reset is therefore timed on data pins only.

=====================
4. Results
=====================

The synthesis runs made so far are listed in the table below. Every run took
the committed RTL at the layout configuration. The slack is the worst setup
slack at the slow corner (WC) as synthesized, with ideal clocks, no wires and
no buffering of high fanout nets. The library cells were run before the
SEC-DED decoder lost its ``$onehot`` call (section 5.4), with that call
replaced by the equivalent power-of-two test in a copy of the RTL.

================  ========  ===========  ==========================  ===========  ===================================
Unit              Cells     Cell area    Macros                      WC slack     Run
================  ========  ===========  ==========================  ===========  ===================================
opw_lib_layout    1,509     208 um2      2, 3,668 um2                +807.8 ps    ``make synth-unit``
opw_csr           13,354    1,867 um2    none                        +967.5 ps    ``make synth-unit``
opw_spm_bank      25,682    3,015 um2    32 (256x32), 11,236 um2     +314.3 ps    ``make synth-unit``
opw_spm_xbar      see 5.1   \-           none                        \-           ``make synth-unit``, stopped
opw_cmdq          see 5.3   \-           \-                          \-           ``make synth-unit``, not finished
opw_bsort         see 5.3   \-           \-                          \-           ``make synth-unit``, not finished
================  ========  ===========  ==========================  ===========  ===================================

The worst setup path of ``opw_csr`` runs from ``doorbell_ready_i`` through nine
cells to ``perf_doorbells_q``. The worst path of ``opw_spm_bank`` runs from
``req_valid_i`` through 16 cells to ``req_ready_o``. The bank was timed with an
earlier form of the port constraint (a virtual clock 100 ps late), which makes
that port path 100 ps worse than the constraint file gives now. Its worst flop
to flop path (``access_row_q`` to ``macro_line_q``, +329.1 ps) owes most of its
delay to one unbuffered inverter with 33 loads, which placement buffers. No
negative setup slack was found in any finished run.

The layout runs are listed in the table below. ``opw_lib_layout`` was taken
through every stage with ``make pnr`` and routed with no router DRC violation.
Its slacks come from extracted parasitics with propagated clocks, and the hold
figures include reset removal. The ``opw_csr`` layout had passed global
routing with no setup or hold violation and was in detailed routing when this
document was written.

================  ========  ===========  ===========  ===========  ===========  =====
Unit              Cells     WC setup     WC hold      BC setup     BC hold      DRC
================  ========  ===========  ===========  ===========  ===========  =====
opw_lib_layout    2,240     +581.7 ps    +30.0 ps     +848.6 ps    +20.7 ps     0
================  ========  ===========  ===========  ===========  ===========  =====

``opw_rd`` and ``opw_wr`` were synthesized with ``make synth-unit`` at the
layout configuration, before placement repair. ``opw_rd`` gave 343,415 cells
and 80 macros with a worst setup slack of -4.4 ns, on a path from ``rst_ni``
into a scan flag that lacked a reset value. That flag has since been reset, and
an earlier run's worst flop to flop path (-2.82 ns, 41 logic levels through
the reorder-buffer read-out) has been shortened, but neither change has been
timed again. ``opw_wr`` gave 227,282 cells and 52 macros with +278 ps of setup
slack. ``opw_sched``, ``opw_norm`` and ``opw_merge`` have not been
synthesized.

The full-size ``make synth`` has not been run. No unit over 20,000 cells has
been placed.

=====================
5. Findings
=====================

5.1 Scratchpad size
-------------------

One bank slice (``opw_spm_bank``) synthesizes to about 25,700 cells, so the
16 banks come to about 410,000 cells. Most of a bank is the 16-way request
multiplexer of 532-bit requests and the 1,648 flops of its pipeline. The
crossbar (``opw_spm_xbar``) synthesized alone is even larger. Its response
return is an AND-OR of 16 banks into every read port, 514 bits wide, and the
generic netlist held 265,600 gates before mapping. The run was stopped after
30 minutes in technology mapping to free the machine for other builds.
Synthesized alone, ``WritePorts`` keeps its default of no write ports, so
all 16 ports get responses. Inside ``opw_spm`` only 11 do, which still leaves
about 180,000 gates. Neither fits one layout run. The bank is under 40,000
cells and can be laid out on its own. The crossbar must be split further,
for example into one response slice a read port (16 banks into 514 bits, about
16,000 cells), each a layout unit.

5.2 Hold at the ports
---------------------

With port delays taken from ``clk_i``, the library unit failed hold after clock
tree synthesis by up to 223 ps at the data and address pins of the RAM
macros, because the inputs reach the macros through one buffer while the
macro clock pins sit 210 ps down the tree. The hold repair inserted 1,245
buffers and stopped at its buffer limit. With the port delays taken from a
flop clock pin (section 3.1) the same unit needed 332 hold buffers and passed.

5.3 Control units
-----------------

The generic netlists handed to technology mapping held about 218,000 gates
for ``opw_cmdq`` and 138,600 for ``opw_bsort``. Mapping had not finished when
this document was written, so no cell counts are given. At these sizes both
are likely to exceed 40,000 cells. In ``opw_cmdq`` every queue context (base,
read-index address, PASID, ring size and three indexes, about 270 bits for
each of 64 queues) is held in flops, and every access selects among all 64.
The context words that are written only while a queue is disabled can move
into an ``opw_ram_1r1w`` of 64 entries, which maps to register-file macros and
leaves the indexes and per-queue flags in flops.

5.4 Synthesis front end
-----------------------

The slang front end of Yosys does not accept ``$onehot`` in synthesized logic.
The SEC-DED decoder used it and stopped every synthesis run until it was
replaced in the RTL. Assertions are ignored by the front end, so system
functions inside ``ifndef SYNTHESIS`` blocks are not affected.
