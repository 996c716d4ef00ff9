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
``OpwDefaultCfg`` is synthesized with its hierarchy kept and timed at the end of
synthesis. Layout is
run unit by unit with ``OpwLayoutCfg``, in which the scratchpad is reduced to
256 KiB, because the whole block is far beyond the 40,000 cells that one layout
run can hold on a 24 GB machine. Every run uses the one configuration file
``syn/config.mk`` and the one constraint file ``syn/constraint.sdc``.

The targets are defined in ``syn/syn.mk`` and are listed in the table below.
The top Makefile calls each of them except ``clean-unit`` as ``make <target>``.

==========================  ============  ==============  =========================================
Target                      Design        Configuration   Result
==========================  ============  ==============  =========================================
``synth``                   opw_top       default         Netlist, cells, area, worst slacks
``synth-unit UNIT=<name>``  one unit      layout          Netlist, cells, area, worst slacks
``sweep``                   every unit    default         Port budget slacks of every layout unit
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

The slang front end writes one module for every instance, so the full design
reaches Yosys as 1,589 modules, one per copy. ``syn/dedupe.tcl`` runs after
elaboration (``SYNTH_CANONICALIZE_TCL``). It points every module that is
identical to an earlier one at that module, drops the copies and sets the keep
attribute on every module that remains. ``syn/dedupe.py`` decides which modules
are identical by comparing their text with the names that Yosys numbers
automatically renumbered in order of appearance, children first. Of the 1,589
modules 244 remain. The 16 bank slices, the 14 wide merge nodes, the eight
filter evaluators and the eight partitioner banks are each mapped once, and the
second merge tree adds no module of its own. The eight subtrees of a tree are
not identical to each other and stay eight modules, and so do the eight leaf
groups of the fetch. The coarse passes then
run once on the whole design, and their flatten step leaves every kept module
in place. ``SYNTH_HIERARCHICAL`` is not used, because it runs the coarse passes
twice. OpenROAD links the hierarchical netlist flat for timing.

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
``CORE_UTILIZATION``                 40, with 12 for ``opw_lib_layout``,       The 167 um tall 2048x39 macro sets the core of
                                     30 for ``opw_spm_bank`` and 8 for         the library unit, 32 macros that of the bank
                                     ``opw_spm_request``                       slice and 3,367 pins that of the request slice
``PLACE_DENSITY``                    0.60                                      Platform default
``NUM_CORES``                        ``nproc``, at most 3                      The machine is shared with other builds
``PRE_CTS_TCL``                      ``syn/reset_timing.tcl``                  Restores reset recovery checks after placement
``SYNTH_CANONICALIZE_TCL``           ``syn/dedupe.tcl`` (``synth`` only)       Identical copies mapped once, every module kept
===================================  ========================================  =================================================

The flow refuses an inferred memory over 4,096 bits, so every such array must
reach synthesis as macros through ``opw_ram_sp`` or ``opw_ram_1r1w``.

=====================
3. Constraints
=====================

3.1 Clock and ports
-------------------

The clock ``core_clock`` is defined on ``clk_i`` with a period of 1876 ps, a
setup uncertainty of 50 ps and a hold uncertainty of 10 ps. Inputs are driven
by ``BUFx2_ASAP7_75t_R`` and every output carries 4 fF.

A path between two layout units is split at the port. The sender's output
delay and the receiver's input delay add up to the cycle, so the logic from a
flop to an output port and the logic from an input port to a flop each have
half the cycle less the setup uncertainty, 888 ps. A path from an input port
to an output port of one unit has no budget and fails by its own delay plus
the uncertainty, so every such path must be registered in one of the units it
joins or moved into one of them. For hold, the sender keeps its outputs for
as long as the receiver assumes. The port delays are given in the table below.

==============  ============================  ===========
Delay           Maximum                       Minimum
==============  ============================  ===========
Input delay     938 ps (half the cycle)       40 ps
Output delay    938 ps (the other half)       -40 ps
==============  ============================  ===========

The port delays are given relative to the clock pin of one flop of the unit
(``-reference_pin``), not to ``clk_i``. Before clock tree synthesis the two are
the same. After it the port delays include the insertion delay that a flop of
the neighbouring unit sees, about 130 ps at the fast corner and 210 ps at the
slow corner for the library unit. Taken from ``clk_i``, every input that
reaches a flop or a macro directly failed hold by that whole delay, and the
hold repair ran out of buffers. A design without flops has only port-to-port
paths, and its port delays are given relative to ``clk_i``.

The budgets are checked on the netlist of ``make synth`` by ``make sweep``
(``syn/sweep.tcl``), which runs in the OpenSTA binary of the ORFS
installation because OpenROAD links only one design in a session. A layout
unit is a module that instantiates its own ``opw_rst_pipe``. For every kept
module of the netlist that is a layout unit, or a copy of one, the script
links the module as top, reads ``syn/constraint.sdc`` and the slow-corner
libraries, and writes the worst setup slack of four kinds of path: input to
register, register to output, input to output and register to register. RAM
macros count as registers. The slacks are taken as synthesized, with ideal
clocks, no wires and no buffering, and every failing path is listed with the
largest fanout it drives, so that a failure caused by one unbuffered net can
be told from one caused by logic depth. ``SWEEP_NETLIST`` and ``SWEEP_UNITS``
select another netlist or a subset of the units. The results are in section
4.1.3.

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
on, and the final report includes them. Inside a unit the reset input
``rst_sync_ni`` comes from the synchronizer in ``opw_top`` and is timed like
any other input. Before placement the reset is therefore timed on data pins
only.

=====================
4. Results
=====================

4.1 Synthesis
-------------

4.1.1 Full-size design
~~~~~~~~~~~~~~~~~~~~~~

The latest ``make synth`` ran with the split port budgets of section 3.1, the
reset pipelines and the registered kill and flush inputs of section 5.12, and
the record route moved into the filter. Its RTL differs from this tree in
``opw_filt`` (the front was split into ``opw_filt_front`` and
``opw_filt_route`` and the load changed after the run), ``opw_sched_plan``,
``opw_sched_table`` and ``opw_wr_port``. The run took 2 hours
23 minutes up to the netlist (peak 5.8 GB) and 6 minutes for the netlist
database (peak 18.2 GB) on a machine shared with a layout run and a test run.
Its figures are listed in the table below, from ``synth_summary.txt`` of the
run folder, with ideal clocks and no wire load.

=====================  ================================================================
Item                   Figure
=====================  ================================================================
Standard cells         4,535,793 (600,177 um2)
Macros                 1,702 (1,165,535 um2)
WC setup               -828.6 ps, total -48,526,664 ps
WC hold                +37.7 ps
BC setup               +159.5 ps
BC hold                -12.0 ps, a read response of the scratchpad into a register file
                       of the probe ports, which hold repair after clock tree synthesis
                       handles
=====================  ================================================================

The worst setup path is 50 cells deep and crosses three units through logic
that sits in no layout unit. It starts at the command register of
``opw_hjoin``, runs through glue of the ``opw_hjoin`` wrapper into a probe read
port, then through glue of the ``opw_spm`` wrapper and the bank arbiter of
``opw_spm_request`` for bank 5, and from its grant through the port of
``opw_part_scatter`` into the forward state of partitioner bank 7. The grant of
a scratchpad request is therefore formed in the same cycle as the request of
another client, across the hash join, the scratchpad and the partitioner.

The earlier runs are recorded below.

``make synth NUM_CORES=2`` was run on the full-size design with the merge of
identical module copies. The machine was shared with several simulator builds
that kept its memory nearly full and its load near 45 on eight cores, so the
elaboration got under a tenth of one core and the synthesis step about half.
Its steps are listed in the table below, with the wall time of each.

=============================================  ===========  ===========================================
Step                                           Wall time    Result
=============================================  ===========  ===========================================
Elaboration and copy merge (canonicalize)      28.4 min     244 unique modules from 1,589, peak 0.9 GB
Coarse passes and memory check                 27 min       Finished, no memory over 4,096 bits
Fine passes up to technology mapping           13 min       Stopped in technology mapping at 4.8 GB
Flop mapping, ABC and statistics               not run      \-
Netlist timing at WC and BC (OpenROAD)         not run      \-
=============================================  ===========  ===========================================

The synthesis step grew to 4.8 GB in technology mapping and was stopped there
when the machine had less than 600 MB left, so that the kernel would not kill
other builds. The run therefore gives no cell count, area, macro count or
slack, and the netlist has not been timed. The per-unit cell counts will come
from the hierarchical statistics in ``synth_stat.txt`` of the run folder.

A later run, ``make synth NUM_CORES=2`` on the tree before the splits of the
merge fetch, merge refill and hash-join units, got further. Its steps are
listed in the table below.

=============================================  ===========  ===========================================
Step                                           Wall time    Result
=============================================  ===========  ===========================================
Elaboration and copy merge (canonicalize)      1.5 min      Peak 0.9 GB
Coarse and fine passes, flop mapping           48 min       Finished
ABC of every module (283 runs)                 80 min       Finished
Netlist clean-up and statistics                \-           Not finished, ended by the out-of-memory killer at 6.3 GB
Netlist timing at WC and BC (OpenROAD)         not run      \-
=============================================  ===========  ===========================================

The run was ended by the kernel's out-of-memory killer after 2 hours 8
minutes, in the clean-up pass after ABC, while a CI run and four top-level
performance runs shared the machine. Two other runs with one and two cores
were ended the same way in technology mapping.

The sixth run, ``make synth`` on the tree with every split of section 4.1.2,
finished. Its steps are listed in the table below.

=============================================  =============  ===========================================
Step                                           Wall time      Result
=============================================  =============  ===========================================
Elaboration and copy merge (canonicalize)      0.7 min        Peak 0.9 GB
Synthesis up to the netlist, ABC included      72.5 min       Peak 5.9 GB, ABC 2,745 s of it
Netlist database (OpenROAD)                    3.9 min        Peak 18.9 GB
Netlist timing at WC and BC (OpenROAD)         about 12 min   Peak about 15 GB
=============================================  =============  ===========================================

The full-size design maps to the figures in the table below, which come from
``synth_summary.txt`` of the run folder.

=====================  ================================================================
Item                   Figure
=====================  ================================================================
Standard cells         4,692,318 (612,529 um2)
Macros                 1,684 (1,163,037 um2): 256 of 2048x39, 794 of 128x64, 572 of
                       32x46 and 62 of 64x64
WC setup               -113,266.2 ps, from the reset synchronizer through one inverter
                       with a fanout of 59,333 to a flop of ``opw_merge_out``
WC hold                +37.7 ps
BC setup               -46,314.3 ps, the same reset net
BC hold                -12.0 ps, a read response of the scratchpad into a register file
                       of the probe ports, which the hold repair after clock tree
                       synthesis handles
=====================  ================================================================

The synthesized netlist is not buffered across the module boundaries that the
hierarchical run keeps, so a net that leaves a module and reaches many flops
in others is driven by one small cell. The reset net of ``opw_rst_sync``
reaches every flop of the design and sets the worst slack. A second timing run
of the same netlist, made for diagnosis only with the paths from the
synchronizer left out, gives -3,922.2 ps. Its worst path runs from the kill
mask of ``opw_sched_table`` through the flush of the ``opw_merge`` wrapper,
which one cell drives into 680 loads in the merge layout units, and the 400
worst endpoints all fail. Both are nets that cross the hierarchy with a high
fanout. The layout flow buffers them after placement, but before that the
design does not meet setup at full size. That run predates the reset pipelines
and the registered flush and kill inputs of section 5.12, which move each such
net into the netlist of one layout unit, and the full-size design has not been
synthesized again since.

Two earlier attempts were stopped. The first had no copy merge, so all 1,589
modules would have been mapped. The second, with the merge and
``SYNTH_HIERARCHICAL``, reached technology mapping after 30 minutes and was
stopped when the machine ran short of memory, although the run itself held
only 0.8 GB.

4.1.2 Units
~~~~~~~~~~~

The synthesis runs are listed in the table below. Every run took the RTL at
the layout configuration through ``make synth-unit UNIT=<module>`` (the same
target as ``make -f syn/syn.mk synth-unit``). The slack is the worst setup
slack at the slow corner (WC) as synthesized, with ideal clocks, no wires and
no buffering of high fanout nets, so a negative figure that comes from one
unbuffered net can change after placement. The run column names the RTL that
was run where it predates the tree. Rows marked "split budgets" were run with
the port delays of section 3.1, and the other rows with an input and output
delay of 20 percent of the cycle on every port, which section 4.1.3 replaces
for the units it lists.

========================  ========  ===========================  ===========  ==================================
Module                    Cells     Macros                       WC slack     Run
========================  ========  ===========================  ===========  ==================================
opw_lib_layout            1,509     2                            +807.8 ps    synth-unit
opw_csr                   13,354    none                         +967.5 ps    synth-unit
opw_spm_bank              6,049     32 (256x32), 11,236 um2      +583.8 ps    synth-unit (1,069 pins)
opw_spm_request           5,488     none                         +324.5 ps    synth-unit (one bank, 3,367 pins)
opw_spm_return            6,697     none                         +1,119.0 ps  synth-unit (one read port slice)
opw_cmdq_core             18,006    10                           +506.9 ps    synth-unit
opw_cmdq_fetch            27,146    none                         +515.7 ps    synth-unit
opw_cmdq_barrier          16,841    none                         +271.6 ps    synth-unit
opw_cmdq_access           5,987     5                            +384.8 ps    synth-unit
opw_cmdq_state            19,633    none                         +285.0 ps    synth-unit
opw_cmdq_index            21,228    none                         +662.2 ps    synth-unit (three reads, two
                                                                              writes)
opw_sched_seq             17,626    38 (32x46 register file)     +471.4 ps    synth-unit, with opw_sched_ctx
opw_sched_stage           18,133    none                         +68.8 ps     synth-unit
opw_sched_join            30,690    none                         +191.0 ps    synth-unit
opw_sched_plan            15,333    none                         +175.5 ps    synth-unit
opw_sched_table           23,942    none                         +566.2 ps    synth-unit
opw_sched_cmd             36,656    none                         +537.1 ps    synth-unit
opw_sched_res             11,643    none                         +548.0 ps    synth-unit
opw_sched_fetch           2,933     8                            +954.5 ps    synth-unit
opw_sched_positions       5,060     5 (64x64 register file)      +853.7 ps    synth-unit
opw_sched_rdmux           2,733     none                         +783.4 ps    synth-unit
opw_sched_records         13,946    none                         +395.4 ps    synth-unit, split budgets
                                                                              (section 3.1)
opw_rd                    211,378   90                           -2,621.4 ps  synth-unit with the hierarchy kept,
                                                                              before the scan split and the
                                                                              registered read-out
opw_rd_scan               132,021   16                           -921.6 ps    synth-unit with the hierarchy kept,
                                                                              before the scan split and the
                                                                              segment register
opw_rd_readout            27,411    74                           +198.0 ps    synth-unit
opw_rd_track              13,062    none                         +654.0 ps    synth-unit
opw_rd_scan_seq           11,157    none                         +292.6 ps    synth-unit
opw_rd_scan_issue         11,820    none                         +55.8 ps     synth-unit
opw_rd_stripe_issue       16,353    none                         +92.5 ps     synth-unit
opw_rd_stripe_plan        29,531    none                         +163.4 ps    synth-unit
opw_rd_deliver_bulk       26,807    none                         +860.1 ps    synth-unit
opw_rd_deliver            24,763    none                         +760.9 ps    synth-unit
opw_rd_scan_walk          13,326    none                         +185.1 ps    synth-unit
opw_rd_gather             11,575    8                            +169.6 ps    synth-unit
opw_rd_extract            36,610    8                            +259.4 ps    synth-unit
opw_rd_ar                 2,021     none                         +305.0 ps    synth-unit
opw_rd_chain              7,055     12 (32x46 register file)     +700.5 ps    synth-unit
opw_rd_client             5,126     none                         +640.0 ps    synth-unit
opw_rd_mul                5,628     none                         +507.4 ps    synth-unit
opw_wr                    191,770   54                           -88.5 ps     synth-unit with the hierarchy kept,
                                                                              before the split into streams,
                                                                              client queues and port
opw_wr_port               29,959    2                            +313.1 ps    synth-unit
opw_wr_stream             34,494    13 (32x46 register file)     +511.7 ps    synth-unit
opw_wr_burst              5,865     none                         +1,027.3 ps  synth-unit
opw_wr_ctrl               6,258     none                         +960.2 ps    synth-unit (one of two)
opw_wr_chain              11,936    13 (32x46 register file)     +548.6 ps    synth-unit
opw_merge_subtree         35,527    none                         +559.7 ps    synth-unit (four leaves, one of
                                                                              eight)
opw_merge_wide            28,831    none                         +569.5 ps    synth-unit (four-wide node, one of
                                                                              seven)
opw_merge_root            47,437    none                         +409.7 ps    synth-unit, before the split into
                                                                              opw_merge_join and opw_merge_tie
opw_merge_store           9,637     64 (128x64 register file)    +1,040.4 ps  synth-unit (one of four per tree)
opw_merge_lcode           22,135    13 (32x46 register file)     +208.2 ps    synth-unit
opw_merge_out             1,606     none                         +437.2 ps    synth-unit
opw_merge_join            32,670    none                         +454.2 ps    synth-unit
opw_merge_leafpos         10,775    none                         +566.3 ps    synth-unit
opw_merge_tie             14,933    none                         +786.7 ps    synth-unit
opw_merge_pack            19,970    none                         +825.1 ps    synth-unit
opw_merge_refill          101,235   none                         +17.5 ps     synth-unit, before the split of
                                                                              section 5.8
opw_merge_refill_issue    31,187    none                         +431.3 ps    synth-unit
opw_merge_refill_next     17,429    none                         +722.9 ps    synth-unit
opw_merge_refill_lists    30,570    none                         +391.5 ps    synth-unit
opw_merge_refill_land     31,764    none                         +276.0 ps    synth-unit
opw_merge_fetch           279,445   8 (128x64 register file)     -84.4 ps     synth-unit, before the split of
                                                                              section 5.9
opw_merge_fetch_issue     6,883     8 (128x64 register file)     +311.0 ps    synth-unit
opw_merge_fetch_group     29,355    none                         +588.4 ps    synth-unit (four leaves, one of
                                                                              eight)
opw_part_ctrl             11,458    14                           +320.3 ps    synth-unit
opw_part_hash             18,633    none                         +649.2 ps    synth-unit
opw_part_hist             8,988     32                           +171.9 ps    synth-unit
opw_part_scatter          285,599   56 (128x64 register file)    +368.6 ps    synth-unit of the wrapper, which
                                                                              only holds opw_part_dispatch,
                                                                              eight opw_part_bank and
                                                                              opw_part_port, so its paths cross
                                                                              units
opw_part_bank             32,398    7 (128x64 register file)     +516.9 ps    synth-unit (one of eight)
opw_part_dispatch         16,589    none                         +577.1 ps    synth-unit
opw_part_align            7,112     none                         +288.7 ps    synth-unit
opw_part_port             6,142     none                         +613.3 ps    synth-unit
opw_part_out              33,702    12                           +350.0 ps    synth-unit
opw_filt_front            50,074    12                           +33.1 ps     synth-unit, split budgets, before
                                                                              the split of section 5.7
opw_filt_front            36,605    12                           +177.4 ps    synth-unit, split budgets
opw_filt_route            14,877    none                         +388.2 ps    synth-unit, split budgets
opw_filt_eval             23,534    19                           +252.8 ps    synth-unit (one of eight)
opw_filt_beats            458       16                           +688.4 ps    synth-unit (inside every
                                                                              evaluator), before the long-value
                                                                              lane layout
opw_norm_col              35,864    none                         +566.7 ps    synth-unit (one of four)
opw_norm_pack             10,831    none                         +929.9 ps    synth-unit
opw_norm_tile             15,596    40 (32 128x64, 8 64x64)      +53.0 ps     synth-unit, split budgets
opw_norm_key              23,315    none                         +1,066.7 ps  synth-unit
opw_bsort_net_lo          32,480    none                         +1,129.8 ps  synth-unit, five stages
opw_bsort_refine          33,962    none                         +331.8 ps    synth-unit
opw_bsort_out             21,308    none                         +497.2 ps    synth-unit
opw_bsort_net_hi          32,653    none                         +853.6 ps    synth-unit, five stages
opw_bsort_in              27,066    32 (128x64 register file)    +128.8 ps    synth-unit
opw_bsort_issue           34,007    none                         +466.0 ps    synth-unit
opw_hjoin                 not run   \-                           \-           stopped in ABC after 25 minutes
opw_hjoin_probe_read      18,058    15 (32x46 register file)     +473.0 ps    synth-unit, after the read ports
                                                                              moved out
opw_hjoin_probe_ports     27,401    48 (32x46 register file)     +705.4 ps    synth-unit (upper half with the
                                                                              walk port, one of two)
opw_hjoin_probe_confirm   47,936    47 (31 32x46, 16 64x64)      +128.5 ps    synth-unit, before the split into
                                                                              opw_hjoin_probe_issue and
                                                                              opw_hjoin_probe_compare
opw_hjoin_probe_issue     12,997    15 (7 32x46, 8 64x64)        +549.2 ps    synth-unit
opw_hjoin_probe_compare   34,926    32 (24 32x46, 8 64x64)       +491.3 ps    synth-unit
opw_hjoin_probe_emit      119,372   27 (24 32x46, 3 64x64)       +86.1 ps     synth-unit with opw_hjoin_walk,
                                                                              before the split (section 5.10)
opw_hjoin_probe_pick      31,932    5 (32x46 register file)      +249.4 ps    synth-unit, with 56 walk requests
                                                                              on register files (section 5.10.2)
opw_hjoin_probe_beat      14,382    none                         +1,083.7 ps  synth-unit (lanes 0 and 1, one of
                                                                              two)
opw_hjoin_probe_chain     31,039    32 (24 32x46, 8 64x64)       +608.3 ps    synth-unit
opw_hjoin_walk            13,439    16 (128x64 register file)    +289.9 ps    synth-unit, with the ring of 336
                                                                              lines (section 5.10.1)
opw_hjoin_build           128,502   24 (32x46 register file)     -1,042.7 ps  synth-unit, 51 minutes, before the
                                                                              split into three units (section
                                                                              5.10)
opw_hjoin_build_read      20,922    24 (32x46 register file)     +412.9 ps    synth-unit
opw_hjoin_build_slot      39,274    24 (32x46 register file)     +138.3 ps    synth-unit
opw_hjoin_build_write     17,797    none                         +315.9 ps    synth-unit
opw_hjoin_store           15,316    none                         +766.7 ps    synth-unit
opw_hjoin_bloom           21,698    none                         +521.2 ps    synth-unit (one of two halves,
                                                                              section 5.10)
opw_hjoin_hash            16,744    none                         +189.9 ps    synth-unit, with the fingerprint
                                                                              (section 5.10.3)
opw_hjoin_unpack          30,615    none                         +286.9 ps    synth-unit, with 12 lanes
                                                                              (section 5.10.3)
opw_hjoin_rowfetch        15,213    20 (32x46 register file)     +478.2 ps    synth-unit
opw_hjoin_unmatched       19,290    22 (32x46 register file)     +243.6 ps    synth-unit
========================  ========  ===========================  ===========  ==================================

Before the split of the run generator, its network ``opw_bsort_net`` came to
66,301 cells with +1,108.8 ps, over the limit. ``opw_cmdq_table``,
``opw_sched``, ``opw_bsort``, ``opw_norm``, ``opw_merge_root``,
``opw_merge_refill``, ``opw_merge_fetch`` and ``opw_hjoin_build`` now only
instantiate layout units. Under the 40,000-cell limit of a layout unit are
every unit in the table above except ``opw_rd``, ``opw_rd_scan``, ``opw_wr``,
``opw_merge_root``, ``opw_part_scatter``, ``opw_hjoin_probe_emit``,
``opw_hjoin_probe_confirm``, ``opw_merge_refill``, ``opw_merge_fetch`` and
``opw_hjoin_build`` as synthesized, which are wrappers of layout units, and the
units that the table marks as over the limit. The failing setup paths are
listed below.

* ``opw_rd`` and ``opw_rd_readout`` before the change of section 5.4.1: the
  worst path ran through the read-out pick into one unbuffered net with a
  fanout of about 75, which alone took about 2,400 ps. With only the pick
  registered, a second run (-2,590.3 ps) showed the same kind of net on the
  write side, where the selected beat count of the captured R beat drove all
  64 ID counters through one gate with a fanout of 74 (2,304 ps). Both sides
  are now registered, and the worst path of ``opw_rd_readout`` runs from
  ``flush_i`` through the pick to ``ctrl_meta_pop_o``. ``opw_rd`` as a whole
  has not been run again.
* ``opw_rd_scan`` before the split: the gather line window into the range join
  of the burst issue and the item queue, 58 levels deep. The burst issue now
  registers each segment on entry, and its worst path runs from the item queue
  head through the burst size to the column cursor.
* ``opw_rd_gather`` before the change of section 5.4.3 (-325.6 ps, 11,735
  cells): ``width_i`` through 31 cells to ``value_chunk_o``, from port to
  port, so it had only the part of the cycle that the input and output delays
  leave.
* ``opw_merge_fetch`` before the split of section 5.9 (-84.4 ps): from
  ``from_memory_i`` through the leaf eligibility and the leaf pick to
  ``pool_pop_leaf_o``, from port to port, where the pick drove a chain of
  seven buffers.
* ``opw_merge_refill`` before the change of section 5.8 (-1,740.4 ps).
* ``opw_merge_refill_issue`` before the change of section 5.8 (-175.7 ps):
  from the current run of a leaf through the burst choice and the end of the
  issuing run to ``key_clear_o``, 33 levels.
* ``opw_part_scatter`` synthesized whole before the port registers of
  section 5.11.2 (-139.3 ps): from the state read of a bank through the flush
  decision, the grant of the shared port and the flush select to ``flush_o``,
  30 levels, so the path crossed the boundary between ``opw_part_bank`` and
  ``opw_part_port`` and ran on into the flush queue of ``opw_part_out``. The
  wrapper now meets setup (+368.6 ps).
* ``opw_sched_plan`` after the chain term of the scratch region changed
  (-310.8 ps): from ``job_i`` through the slot multiple of the key columns and
  the chain term to the scratch total. The chain term now takes the slot
  multiple that the plan registers in its check step, an assertion checks
  that the two agree, and the scheduler unit testbench (``make -C
  dv/unit/sched run``) gives the same results as before.
* ``opw_hjoin_build`` before its split: from the pending-insert queue through
  the slot choice of a bucket line to the line write queue, 56 levels (section
  5.10).
* ``opw_hjoin_probe_emit`` before the changes of section 5.10: from
  ``join_type_i`` to ``load_ecc_o`` (-353.1 ps), then from ``chain_base_i`` to
  ``chain_rd_req_o`` (-196.6 ps).

``opw_bsort_out`` failed by 40.5 ps on the port-to-port path from
``lanes_per_record_i`` through the lane positions and the permutation to
``store_row_o`` (17,917 cells). The writer now copies the lane count into a
flop, keeps the lane positions of the next line in registers and registers the
lane-store rows, so the store read follows the line issue by one cycle. It
still issues one line a cycle, and the run generator keeps 3.96 records a
cycle in its unit testbench (``make -C dv/unit/bsort test``).

The earlier failures of ``opw_cmdq_table`` (-282.1 ps), ``opw_sched``
(-362.9 ps), ``opw_sched_seq`` (-524.0 ps) and ``opw_sched_plan`` (-114.5 ps)
are gone in their layout units. Those of ``opw_norm_col`` (-55.8 ps) and
``opw_merge_lcode`` (-81.8 ps) are gone after the changes of section 5.6. The root of the merge tree failed by
7,288 ps before its leaf storage and leaf codes moved to their own units.

Before placement, some inputs reach a RAM macro pin directly and fail hold by a
few picoseconds until the hold repair after clock tree synthesis: the beat
queue data of ``opw_filt_beats`` (in every ``opw_filt_eval``) and the record
queue data of ``opw_filt_front`` (4.9 ps at the slow corner and 12.8 ps at the
fast corner),
``grant_last_i`` of ``opw_rd_readout`` (the same figures), ``init_state_i`` of
``opw_part_bank`` (2.8 ps at the fast corner) and ``fetch_ctx_queue_i`` of
``opw_cmdq_access`` (6.6 ps at the fast corner). The same holds for the
row-ID ring data ``list_data_i`` of ``opw_rd_gather`` and for the response
data of every hash-join read port, in ``opw_hjoin_build_read``,
``opw_hjoin_probe_ports``, ``opw_hjoin_probe_chain``,
``opw_hjoin_probe_compare``, ``opw_hjoin_rowfetch`` and
``opw_hjoin_unmatched``, the window data of ``opw_hjoin_probe_read`` and the
key ring data of ``opw_hjoin_probe_issue`` (at most 4.9 ps at the slow
corner and 12.8 ps at the fast corner). In ``opw_hjoin_build_slot`` the slot
use flops reach the data pins of the table register files and fail hold by
8.3 ps at the fast corner before placement. In ``opw_wr_stream`` a strobe flop
reaches the data pin of a beat register file and fails hold by 3.8 ps at the
fast corner before placement.

4.1.3 Port budgets
~~~~~~~~~~~~~~~~~~

The sweep of section 3.1 has been run on the netlists of single units, each
from ``make synth-unit UNIT=<module>`` followed by ``make sweep
SWEEP_NETLIST=<netlist of that run> SWEEP_UNITS=<module>``, and not yet on a
full-size netlist. The units were chosen as those most likely to fail the
split budgets: the units changed for them, the units with the lowest slack in
section 4.1.2 and the units with valid or ready outputs formed in the same
cycle. Their worst setup slacks at the slow corner are listed in the table
below, in ps, where a dash means that the unit has no path of that kind.

==========================  ========  ============  ============  ============  ============
Unit                        Cells     Input to      Register to   Input to      Register to
                                      register      output        output        register
==========================  ========  ============  ============  ============  ============
opw_bsort_in                27,408    -775.7        +259.2        -312.8        -7.6
opw_bsort_issue             34,058    +279.6        +179.8        -670.6        +1128.0
opw_filt_front              36,617    +177.4        +312.4        \-            +374.0
opw_filt_route              14,877    +424.4        +388.2        \-            +991.8
opw_hjoin_build_slot        41,058    -190.4        -347.1        -941.9        +404.3
opw_hjoin_probe_compare     35,086    -86.4         +239.5        -610.6        +775.1
opw_hjoin_probe_issue       12,861    +210.6        +297.1        -563.3        +1049.6
opw_merge_fetch_group       29,706    +261.4        +30.8         -517.9        +890.9
opw_merge_fetch_issue       7,083     -167.2        +78.4         -743.3        +638.6
opw_merge_refill_lists      30,486    +45.2         +136.1        -759.2        +929.6
opw_norm_key                23,246    +508.4        +552.1        \-            +1356.0
opw_norm_pack               9,289     +465.4        +591.9        -238.7        +1296.5
opw_norm_tile               15,636    +53.0         +210.8        \-            +306.0
opw_part_dispatch           14,438    +370.2        +214.6        -551.6        +1076.2
opw_rd_scan_issue           11,992    -507.1        -419.0        -299.7        +227.7
opw_rd_stripe_issue         16,106    -435.8        +741.5        \-            +243.4
opw_sched_join              30,813    -170.0        +752.1        \-            +278.5
opw_sched_records           13,946    +395.4        +711.3        \-            +1258.5
opw_sched_stage             18,270    -44.6         -7.1          -912.1        +724.5
==========================  ========  ============  ============  ============  ============

The queue and scheduler units whose rules changed in this tree were
synthesized with the split budgets too, with ``make synth-unit`` alone. Their
worst setup slack at the slow corner and its path are listed in the table
below. Every path but that of ``opw_sched_plan`` runs from an input port to an
output port.

==========================  ========  ===========  ================================================
Unit                        Cells     WC slack     Worst path
==========================  ========  ===========  ================================================
opw_cmdq_access             6,103     -709.1 ps    ``state_i`` to ``writeback_ctx_grant_o``
opw_cmdq_barrier            17,487    -358.7 ps    ``state_i`` to ``fail_valid_o``
opw_cmdq_core               20,360    -658.2 ps    ``retire_i`` to ``fail_code_o``
opw_cmdq_state              20,120    -829.7 ps    ``header_ack_index_i`` to ``header_ack_next_o``
opw_sched_plan              15,100    -438.4 ps    ``rows_i`` to ``dividend_q``
opw_sched_seq               17,580    -575.5 ps    ``merge_next_i`` to ``plan_rows_o``
opw_sched_table             24,361    -596.3 ps    ``sel_i`` to ``sel_kind_o``
opw_wr_port                 30,263    -807.8 ps    ``stream_job_i`` to ``stream_burst_take_o``
==========================  ========  ===========  ================================================

The launch pick of ``opw_cmdq_core`` runs two round-robin searches side by
side, over every launchable queue and over those that hold a barrier packet.
``launch_ready_i`` only selects between them and ``enable_i`` only qualifies
the pick, and a packet picked in the cycle its queue is recalled is cancelled
in the data stage. Its paths at the slow corner, from the same synthesis
run, are listed in the table below.

============================================================================  ===========
Path                                                                          WC slack
============================================================================  ===========
``launch_ready_i`` to ``launch_pick_queue_o``                                 -398.4 ps
``launch_ready_i`` to ``launch_pick_valid_o``                                 -364.6 ps
``enable_i`` to ``launch_pick_valid_o``                                       -340.2 ps
``held_packet_i`` to ``launch_pick_queue_o``                                  -579.5 ps
``state_i`` to ``launch_pick_queue_o``                                        -575.5 ps
Worst input to register, ``held_packet_i`` to the packet-buffer read address  +11.4 ps
Worst register to register                                                    +878.4 ps
Worst register to output, release arbiter to ``writeback_ctx_queue_o``        +160.1 ps
============================================================================  ===========

``enable_i`` does not reach ``launch_pick_queue_o``. The worst
input-to-register path ends on a net of ten read-address pins that synthesis
leaves unbuffered, about 330 ps of the path.

The figure of ``opw_sched_seq`` was taken before its accepted-continuation
flag was registered, and that of ``opw_sched_plan`` includes an input to
register path (``rows_i`` to ``dividend_q``) that gave -299.1 ps on the tree
before the change of its refusal checks, so about 100 ps of it follows from
synthesis varying with the rest of the unit.
``opw_hjoin_build_slot`` came to 41,058 cells with the split budgets, over the
40,000 cells of a layout unit, against 39,274 with the earlier budgets.

Most failures are paths from an input port to an output port, which the split
budgets give no time at all. They include a command handshake (``cmd_valid_i``
to ``start_o`` of ``opw_bsort_in``), the pool pop of
``opw_merge_fetch_issue``, the segment ready of ``opw_rd_scan_issue`` and the
group ready of ``opw_norm_pack``, and inputs that reach outputs through logic
in ``opw_sched_stage``, ``opw_hjoin_build_slot``, ``opw_bsort_issue``,
``opw_part_dispatch``, ``opw_merge_fetch_group``, ``opw_merge_refill_lists``
and the two probe units. Each needs a register in one of the two units of its
boundary, as in the filter front (section 5.7), or, for an input that is held
for a whole pass, a register of that input. The input-to-register failure of
``opw_bsort_in`` comes from one inverter that drives 33 loads in 1,045 ps, a
net that is not buffered before placement, and its register-to-register path
of -7.6 ps runs through the same net. The failing paths are listed below with
the largest fanout that each drives.

* ``opw_bsort_in``, input to register, -775.7 ps, from ``rec_i[0]`` to ``store_write_row_q[1]``, largest fanout 33
* ``opw_bsort_in``, input to output, -312.8 ps, from ``cmd_valid_i`` to ``start_o``, largest fanout 10
* ``opw_bsort_in``, register to register, -7.6 ps, from ``job_o[1]`` to ``store_write_row_q[1]``, largest fanout 33
* ``opw_bsort_issue``, input to output, -670.6 ps, from ``net_data_i[1103]`` to ``merged_o[2272]``, largest fanout 10
* ``opw_hjoin_build_slot``, input to register, -190.4 ps, from ``layout_i[82]`` to ``table_valid_q[3]``, largest fanout 33
* ``opw_hjoin_build_slot``, register to output, -347.1 ps, from ``c_from_place_q`` to ``write_push_o``, largest fanout 33
* ``opw_hjoin_build_slot``, input to output, -941.9 ps, from ``layout_i[82]`` to ``write_push_o``, largest fanout 33
* ``opw_hjoin_probe_compare``, input to register, -86.4 ps, from ``slot_lanes_i[1]`` to ``u_verify.g_keys.u_key.g_ram.write_ptr_q[1]``, largest fanout 10
* ``opw_hjoin_probe_compare``, input to output, -610.6 ps, from ``compared_i[3]`` to ``equal_row_o[279]``, largest fanout 10
* ``opw_hjoin_probe_issue``, input to output, -563.3 ps, from ``head_ecc_i`` to ``verify_index_o[18]``, largest fanout 10
* ``opw_merge_fetch_group``, input to output, -517.9 ps, from ``long_keys_i`` to ``code_to_ram_o[3]``, largest fanout 10
* ``opw_merge_fetch_issue``, input to register, -167.2 ps, from ``fill_want_i[7]`` to ``u_codes.g_macro.g_row[0].g_col[0].g_128x64.u_macro/raddr_in[1]``, largest fanout 17
* ``opw_merge_fetch_issue``, input to output, -743.3 ps, from ``eligible_i[1]`` to ``pool_pop_leaf_o[4]``, largest fanout 10
* ``opw_merge_refill_lists``, input to output, -759.2 ps, from ``pool_base_i[2]`` to ``pool_line_o[328]``, largest fanout 10
* ``opw_norm_pack``, input to output, -238.7 ps, from ``rec_ready_i`` to ``group_ready_o``, largest fanout 10
* ``opw_part_dispatch``, input to output, -551.6 ps, from ``lanes_i[0]`` to ``entry_o[4265]``, largest fanout 10
* ``opw_rd_scan_issue``, input to register, -507.1 ps, from ``column_i[2]`` to ``col_end_q[55]``, largest fanout 10
* ``opw_rd_scan_issue``, register to output, -419.0 ps, from ``u_items.out_data_o[106]`` to ``burst_beats_o[2]``, largest fanout 10
* ``opw_rd_scan_issue``, input to output, -299.7 ps, from ``striped_i`` to ``seg_ready_o``, largest fanout 10
* ``opw_rd_stripe_issue``, input to register, -435.8 ps, from ``num_columns_i[1]`` to ``u_stripe.last_q[50]``, largest fanout 10
* ``opw_sched_join``, input to register, -170.0 ps, from ``head_i[130]`` to ``head_value_q[63]``, largest fanout 3
* ``opw_sched_stage``, input to register, -44.6 ps, from ``ctx_i[1211]`` to ``level_runs_q[42]``, largest fanout 10
* ``opw_sched_stage``, register to output, -7.1 ps, from ``level_shift_q[0]`` to ``leaf_plan_o[109]``, largest fanout 10
* ``opw_sched_stage``, input to output, -912.1 ps, from ``ctx_i[1140]`` to ``leaf_plan_o[285]``, largest fanout 5

4.2 Layout
----------

The layout runs are listed in the table below. ``opw_lib_layout`` was taken
through every stage with ``make pnr`` and routed with no router DRC violation.
Its slacks come from extracted parasitics with propagated clocks, and the hold
figures include reset removal.

================  ========  ===========  ===========  ===========  ===========  =====
Unit              Cells     WC setup     WC hold      BC setup     BC hold      DRC
================  ========  ===========  ===========  ===========  ===========  =====
opw_lib_layout    2,240     +581.7 ps    +30.0 ps     +848.6 ps    +20.7 ps     0
opw_cmdq_fetch    26,380    +296.9 ps    +15.8 ps     +713.8 ps    +15.1 ps     0
opw_cmdq_barrier  21,105    -523.0 ps    +11.6 ps     -271.9 ps    +7.8 ps      0
opw_cmdq_core     28,647    -876.0 ps    -7.4 ps      -470.5 ps    -86.8 ps     0
================  ========  ===========  ===========  ===========  ===========  =====

``opw_cmdq_barrier`` was taken through every stage with ``make pnr
UNIT=opw_cmdq_barrier`` with the barrier unit, constraints and flow of this
tree. It is the layout run of the split port budgets
of section 3.1 and of the barrier abort rule of the specification (section
14.2). Its core is used to 45.6 percent (5,533.1 um2), and the run took about
3 hours on a machine shared with a full-size synthesis and a test run. It
fails setup at both corners on the path from ``state_i`` through the abort
check of the flight head to ``fail_valid_o``, 10 cells from input port to
output port, which the split budgets give no time. The timing repair after
clock tree synthesis worked on 1,391 failing endpoints and did not close the
worst path, and the final total is -163,570.8 ps at the slow corner. Hold is
met at both corners, with reset recovery and removal included.

``opw_cmdq_core`` was taken through every stage with ``make pnr
UNIT=opw_cmdq_core`` on this tree. Its 6,636 pins need a longer die edge than
the default utilization gives, so ``syn/config.mk`` sets a core utilization of
18 percent, and the unit ends at 21.0 percent of a 27,090.5 um2 core. Its
global route leaves overflow beside the macro columns, 551 tracks after 5
congestion iterations. The layer adjustment of the flow does not apply on this
platform, whose own global route script sets it, so the overflow is left to the
detailed router, and ``syn/grt_allow_congestion.tcl`` keeps it through the
incremental routes of the step. The timing repair of the global route step
iterates on that overflow for over an hour, and after its antenna repair the
parasitics estimate finds no global route, so both are skipped for this unit.
The detailed router went from 10,166 violations after its first pass to none
after its sixteenth, and the run took 87 minutes. The setup misses at both
corners run from input port to output port, the worst from ``hold_ok_i``
through the launch pick to ``launch_pick_queue_o``. Hold fails at both corners
on paths from ``buffer_write_data_i`` to the write-data pins of the
packet-buffer macros, and reset recovery from ``rst_sync_ni`` to the error-log
arbiter fails by -273.0 ps at the slow corner.

``opw_cmdq_fetch``, the largest layout unit of ``opw_cmdq``, was taken through
every stage with ``make pnr UNIT=opw_cmdq_fetch`` on the tree before the reset
pipelines were added (commit 5ee6aff). Its core is used to 40.9 percent
(9,042.9 um2). The detailed router of the first run was ended by the kernel's
out-of-memory killer at 70 percent of its first iteration, when simulator
builds filled the machine, and the same command finished the run from the
saved global route. ``make layout-table`` reads ``final_summary.txt`` of every
unit that has been laid out and prints the rows of this table. The other
units of section 4.1.2 have not been laid out, apart from the bank slice
below.

The first seven runs of ``make pnr UNIT=opw_spm_bank`` took the earlier bank
slice, which held the bank arbiter and had a request port for every engine
port. Its first run stopped at pin placement, because the slice had about
9,100 pins and needed a die perimeter of about 870 um, which the 40 percent
core utilization did not give. ``syn/config.mk`` then set a utilization of
25 percent for this unit. In the second run, after clock tree synthesis, the hold repair inserted
1,020 buffers and met hold, and the setup repair left one path at -11.35 ps
(total -11.35 ps) at the slow corner, ending at a data pin of a bank macro.
Global routing of the second run ran all 30 congestion iterations and stopped
with GRT-0116 (routing finished with congestion): 36,802 nets, 1,283,564 um of
wire and 355,890 vias, at 28.8 percent of the routing resources, with a total
overflow of 14 edges spread over M2 to M7. The run therefore has no detailed
route, DRC count or extracted slack. After two attempts the bank slice is not
routed, and its best figure is the -11.35 ps setup slack after clock tree
synthesis. A third run would allow the global router to leave the 14
overflowed edges to the detailed router (``-allow_congestion`` in
``GLOBAL_ROUTE_ARGS``) or lower the placement density of the slice.

``syn/config.mk`` then set ``-allow_congestion`` for the bank slice. The third
run with it reached detailed placement (global placement took 27.5 minutes on
a loaded machine) and did not finish within the session, so it gives no new
figure.

A fourth run, ``make pnr UNIT=opw_spm_bank NUM_CORES=2`` from an empty work
folder, had reached global placement when it was stopped at the end of the session,
after 2 hours 21 minutes. Its
finished stages are listed in the table below. The slacks after floorplan are
taken with ideal clocks and no wires, and the hold figure is the data pin of a
bank macro, which the hold repair after clock tree synthesis handles.

=====================  ===========  ==========================================================
Stage                  Wall time    Figures
=====================  ===========  ==========================================================
Synthesis              4.1 min      15,775 cells and 32 macros
Floorplan              6.1 min      16,326 instances, WC setup +336.9 ps, BC hold -11.2 ps
Macro placement        22.0 min     \-
Tap cells, power grid  1.0 min      \-
Placement without IO   2.9 min      \-
Pin placement          0.6 min      \-
Global placement       102 min      Not finished, overflow 0.50 at iteration 2,980
=====================  ===========  ==========================================================

The global placer ran its routability mode, in which the estimated routing
congestion of the densest 2 percent of the slice stayed above 1.1 after three
inflation rounds. The run was slowed by the load of the machine, and gives no
route, DRC count or extracted slack. The bank slice is still not routed.

A fifth run, ``make pnr UNIT=opw_spm_bank NUM_CORES=1`` from an empty work
folder, ran the global placer in its timing-driven mode without the
routability mode. It finished placement and clock tree synthesis and was in
global routing when the session ended. Its stages are listed in the table
below, with the worst setup slack at the slow corner after each stage. The
machine ran several simulator builds at the same time, so the wall times are
long.

=====================  ===========  ==========================================================
Stage                  Wall time    Figures
=====================  ===========  ==========================================================
Synthesis              1.4 min      15,775 cells and 32 macros
Floorplan              6.7 min      WC setup +336.9 ps
Macro placement        7.3 min      \-
Global placement       66.2 min     WC setup -139.0 ps
Resizing               22.4 min     WC setup -79.2 ps
Detailed placement     53.9 min     WC setup -69.4 ps
Clock tree synthesis   finished     WC setup -16.95 ps, total negative slack -33.4 ps
=====================  ===========  ==========================================================

The run gives no route, DRC count or extracted slack yet. The best figure of
the bank slice is therefore -11.35 ps of setup slack after clock tree
synthesis, from the second run.

A sixth run, ``make pnr UNIT=opw_spm_bank NUM_CORES=2`` from an empty work
folder on the same settings, gave the same figures as the fifth up to clock
tree synthesis (-16.95 ps of setup slack, total -33.4 ps, hold met by
0.02 ps). Its stages are listed in the table below.

=====================  ===========  ==========================================================
Stage                  Wall time    Figures
=====================  ===========  ==========================================================
Synthesis              1.0 min      15,775 cells and 32 macros
Floorplan              3.9 min      WC setup +336.9 ps
Global placement       10.4 min     WC setup -139.0 ps
Resizing               21.5 min     \-
Detailed placement     14.6 min     WC setup -69.4 ps
Clock tree synthesis   29.5 min     WC setup -16.95 ps, total negative slack -33.4 ps
Global routing         46.5 min     Finished with congestion: 36,805 nets, 1,285,907 um,
                                    28.8 percent of the resources, 10 overflowed edges
Repair after routing   \-           Not finished, still running when the session ended
=====================  ===========  ==========================================================

Global routing left 10 overflowed edges to the detailed router, against 14 in
the second run. The run had not reached detailed routing when the session
ended, so it gives no DRC count or extracted slack, and the bank slice is
still not routed.

A seventh run, ``make pnr UNIT=opw_spm_bank NUM_CORES=2`` from an empty work
folder, skipped the repair after global routing
(``SKIP_INCREMENTAL_REPAIR``), which had not finished in the sixth run. Its
stages are listed in the table below.

=====================  ===========  ==========================================================
Stage                  Wall time    Figures
=====================  ===========  ==========================================================
Synthesis              1.3 min      15,775 cells and 32 macros
Floorplan              5.3 min      \-
Global placement       11.4 min     \-
Resizing               24.7 min     \-
Detailed placement     22.2 min     \-
Clock tree synthesis   13.7 min     WC setup -16.95 ps, total negative slack -33.4 ps
Global routing         63.7 min     Finished with congestion: 1,285,907 um, 28.8 percent of the
                                    resources, 10 overflowed edges
=====================  ===========  ==========================================================

The first global route of the seventh run finished with the same 10
overflowed edges as the sixth. The incremental route that the flow runs after
power recovery is not given ``-allow_congestion``, so it stopped the stage with
GRT-0116 and the detailed router was not started. The earlier bank slice was
not routed in seven runs.

The bank arbiter has since moved to the request slice (section 5.1), and the
bank slice has one request port and one response port, 1,069 pins in all. Its
core is set by its 32 macros at a utilization of 30 percent, and the settings
that the seven runs added for 9,100 pins (placement without the routability
mode, ``-allow_congestion`` and no repair after global routing) are removed.
An eighth run, ``make pnr UNIT=opw_spm_bank`` on this slice from a clean
clone, stopped in clock tree synthesis. Its stages are listed in the table
below. The machine was heavily loaded, so the wall times are long.

=====================  ===========  ==========================================================
Stage                  Wall time    Figures
=====================  ===========  ==========================================================
Floorplan              16 s         Die of 206.7 um by 206.7 um, 6,509 cells and 32 macros
Macro placement        80.9 min     \-
Global placement       1.7 min      Routability mode, estimated overflow in 0.08 percent of
                                    the tiles, estimated WC setup +739 ps
Resizing               24 s         \-
Detailed placement     18 s         \-
Clock tree synthesis   23 s         No setup violation. Hold failed at 427 endpoints (WNS
                                    -136.3 ps, TNS -30,035 ps), and the repair stopped at its
                                    buffer limit (RSZ-0060) after 2,330 buffers with WNS
                                    -43.1 ps and TNS -2,133 ps left
=====================  ===========  ==========================================================

The hold failures are at the write data pins of the macros. The slice has no
flop between its request pins and the macros, so those pins are reached from
the input ports through at most the encoder, with the 40 ps minimum input
delay of section 3.1, while the macro clock pins sit on their own clock net.
The earlier slice drove the macros from its own access register, and its hold
repair met hold with 1,020 buffers. The slice is therefore not yet routed.

=====================
5. Findings
=====================

5.1 Scratchpad size
-------------------

The scratchpad is split into the three kinds of layout unit listed in the
table below. Pins and cells are given at the layout configuration.

===================  =========  ====================================================  ======  ======
Unit                 Instances  Contents                                              Pins    Cells
===================  =========  ====================================================  ======  ======
``opw_spm_request``  16         Round-robin grant among the ports that address the    3,367   5,488
                                bank, write data select, grant register
``opw_spm_bank``     16         SECDED encoders, 32 macros of 256x32, read pipeline   1,069   6,049
                                and decoders
``opw_spm_return``   11         Selection of the bank that answers the read port      8,821   6,697
===================  =========  ====================================================  ======  ======

The request slice registers the one access that its bank grants in a cycle,
and those flops drive the macro pins of the bank slice directly. An access is
therefore performed in the cycle after its grant, in grant order, and a read
returns five cycles after it was accepted, as before the split. The bank slice
carries the port, job and row of a read beside the data, so the response
slices and the error report need nothing from the request side. Only write
ports enter the write data select, so a request slice takes five write data
inputs, not sixteen. The bank decode of each port's line and the OR of the
per-bank ready signals stay in ``opw_spm``.

The earlier bank slice held its own arbiter and took a request port from every
engine port, about 9,100 pins for 15,775 cells, and was not routed in seven
layout runs (section 4.2). The earlier single crossbar held 265,600 generic
gates and did not finish mapping. The response slice still takes every bank's
response, so it has nearly as many pins as the earlier bank slice. It has not
been through layout.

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

The queue contexts of ``opw_cmdq`` that are written only while a queue is
disabled (base, ring size, PASID and read-index address) are held in two
64-entry register-file RAMs that take the same writes. One copy serves the
fetch address stage and the other the doorbells, register accesses and the
read-index write-back. This took the unit from about 218,000 generic gates to
148,552 cells. The unit is now split into layout units placed side by side
inside ``opw_cmdq``: the core (18,006 cells), the packet fetch (27,146), the
barrier engine (16,841) and the queue table. The queue table
``opw_cmdq_table`` only instantiates layout units: the doorbell and register
access unit ``opw_cmdq_access`` (doorbell pipeline, queue register requests,
context RAMs and error log), the queue state ``opw_cmdq_state`` and the write,
fetch and read index tables, each an ``opw_cmdq_index`` with only the read and
write ports it needs. ``make synth-unit`` takes ``opw_cmdq_index`` with its
default ports, three reads and two writes as in the read index table, which
are the most of the three.

The doorbell read stage forms the write-index and read-index differences and
the check stage compares them with the ring size. The write-index difference
is formed twice, against the table and against the value that the check stage
is writing, and the select between the two follows the subtract. The doorbell
therefore still takes two stages.

``opw_sched`` also only instantiates layout units: the sequencer
``opw_sched_seq`` with its context RAM, the descriptor beats, pass counts and
merge geometry in ``opw_sched_stage``, the JOIN steps ``opw_sched_join``, the
job table, which also returns the fields of the job that the sequencer has
selected, the descriptor fetch, the read multiplexer, the resources, the
command builders and the plan. The context RAM takes its read and write
requests from flops, so the service pick and the launch handshake no longer
drive the enable and address pins of its 38 macros, and a service reads the
context one cycle later than before. The plan registers the slot multiple
before it forms the row products.

A partitioned JOIN that suspends has ``opw_sched_join`` turn the four region
ends of its walk into line offsets from scratch_base, and the continuation
carries them with the partition indices (Opuwo-DBA Interface, section 6.5). On
a RESUME the sequencer loads them with the continuation beat, and
``opw_sched_join`` adds scratch_base back, checks the fields against the level
1 partition bits and the scratch size, and goes straight to the header reads
of the saved partition. The adds, subtracts and checks are registered in the
first two of the four stages that a JOIN step already takes, so a step takes
no more cycles than before. A refused continuation clears the resume flag of
the job table as a refused SORT continuation does, so no HELD count changes.
The added logic takes ``opw_sched_join`` from 26,324 to 30,690 cells, and its
worst path now runs from the context into the region add (+191.0 ps).

The cycles of the JOIN packets of test_join_resume_partitions (``make -f
dv/test.mk test``) are listed in the table below. The JOIN has four
partitions of about 3,300 build rows of 64-byte keys and 6,551 pairs in all.

=================================================  ============  ==================
Packet                                             Cycles        Stops in
=================================================  ============  ==================
JOIN, output region for all pairs                  117,467       \-
JOIN, region of 2,500 pairs                        81,501        partition 1
RESUME, region of 2,500 pairs                      55,886        partition 3
RESUME, region for the rest                        19,410        \-
=================================================  ============  ==================

The last RESUME builds and probes partition 3 alone. A JOIN on chip gains
nothing from the saved walk, and every RESUME of test_join_resume_chain takes
7,237 to 7,861 cycles against 6,926 for the whole JOIN, because it builds and
probes again and drops the pairs already emitted.

The write DMA ``opw_wr`` is split the same way into four record streams
(``opw_wr_stream``), two control client queues (``opw_wr_ctrl``), the chain
writer queue (``opw_wr_chain``), the burst client (``opw_wr_burst``) and the
port unit (``opw_wr_port``) that holds the AW and W issue, the B routing and
the release fence.

The chain writer queue takes one chain line a cycle from the hash-join build
and gathers lines at consecutive addresses of one job into a burst of up to 16
beats that never starts a line on a new 4 KiB page. The line data wait in a
16-entry FIFO in RAM and leave as W beats once their burst is granted. The
burst being formed is offered to the port only when it holds 16 lines or when
no line has arrived for 8 cycles. A burst offered at once would leave with a
single line whenever a B response frees a slot, so under a steady stream of
lines the bursts would stay short. At most 16 chain bursts are on the port.
The B response of a burst answers each of its lines in turn with the burst's
error, and the release fence takes back all of its lines at once.

With these bursts the build of test_join_dup_key_chain_area writes its 21,043
memory chain lines at about 0.21 lines a cycle, which is the rate at which the
build fills them, and the test ends after about 315,000 cycles instead of about
600,000 (``make -f dv/test.mk perf``). Its 136 s of wall time on one machine
grew past 410 s when that machine was fully loaded, so it stays in the perf
list. The opw_wr unit testbench (``make -C dv/unit/wr run``) writes
1,000 chain lines at consecutive addresses at 0.595 lines a cycle in 63 bursts
with 300 cycles of write-response latency.

5.4 Read DMA units
------------------

The read DMA is a wrapper of layout units. The client queues, the AR arbiter,
the ID pool, the reorder buffer, the delivery, the row-ID gather and the shared
multiplier are placed directly in ``opw_rd``. The scan wrapper ``opw_rd_scan``
holds the sequencer, the chunk walk, the burst issue, the two tile planners and
the extraction. The internal types and sizes and the width tables of the scan
(values a beat and full bytes a beat) are in ``opw_rd_pkg``. The units are
listed in the table below, and their synthesis results are in section 4.1.2.

==========================  ===================================================
Unit                        Contents
==========================  ===================================================
opw_rd_client               Request queues and three splitters
opw_rd_ar                   AR pick and register
opw_rd_track                ID pool, control rings, scan cap and borrowing,
                            registered release
opw_rd_readout              R capture, order queues, pick, and the reorder
                            buffer on 72 register files
opw_rd_deliver              Drop rule, error pick and the three control queues
opw_rd_deliver_bulk         Refill and scan response queues
opw_rd_chain                Chain burst queue head, drop rule and chain
                            response queue
opw_rd_gather               Row-ID ring, address queue, line reuse
opw_rd_mul                  Shared 64 by 16 bit multiplier
opw_rd_scan_seq             Command and segment sequencer
opw_rd_scan_walk            Chunk walk registers
opw_rd_scan_issue           Segment register, range join, item queue and burst
                            issue
opw_rd_stripe_issue         Tile planner that issues column reads ahead
opw_rd_stripe_plan          Tile planner that paces delivery, and the plan queue
opw_rd_extract              Chunk queue on eight register files, byte
                            alignment and placement
==========================  ===================================================

Both tile planners are instances of ``opw_rd_stripe``. Each is wrapped in a
module of its own so that it can be synthesized and placed alone.

5.4.1 Read-out timing
~~~~~~~~~~~~~~~~~~~~~

The read-out picks one client of the reorder buffer a cycle. The pick is
registered before it addresses the buffer, because the read address drives all
72 register files, so a beat leaves the buffer two cycles after its pick. The
write side is registered in the same way. A captured R beat is written one
cycle after capture, and every ID counts its own beats, so no selected count is
fanned out to all IDs. A beat is picked one cycle after it is counted at the
earliest and read one cycle after the pick, so its write is always complete
before the read. ``opw_rd_track`` registers the bulk ID release, so a bulk ID
returns to the pool one cycle after the last beat of its burst is picked.

The loop from the pick to the count of a response queue is one cycle longer as
a result. A client is picked only while its queue count plus its picks of the
last two cycles is below its depth, so every queue has one entry more than
before: four in the refill and scan queues (``RdRspDepth``) and three in
the control queues (``RdCtrlRspDepth``). The extra entries bring
``opw_rd_deliver_bulk`` to 39,350 cells, so another queue entry or beat field
there would take it over the 40,000-cell limit. The rates of the rd unit testbench
(``make -C dv/unit/rd run``) before and after the change are given in the table
below.

============================================  ==============  ======  =====
Case                                          Unit            Before  After
============================================  ==============  ======  =====
Scan, one 8-byte column                       beats a cycle   0.920   0.924
Scan, one 64-byte column                      beats a cycle   0.925   0.924
Scan, four 8-byte columns                     beats a cycle   0.851   0.855
Scan, eight 2-byte columns                    beats a cycle   0.597   0.597
Scan, two 1-byte columns                      beats a cycle   0.913   0.911
Scan, three 4-byte columns                    beats a cycle   0.843   0.842
Gather, 8-byte column, random rows            rows a cycle    0.063   0.063
Gather, 8-byte column, increasing rows        rows a cycle    0.588   0.585
Gather, four 4-byte columns, random rows      rows a cycle    0.016   0.016
Gather, four 4-byte columns, increasing rows  rows a cycle    0.189   0.189
Fetch dispatch, request to ARVALID            cycles          2       2
============================================  ==============  ======  =====

The "After" column includes the item register of ``opw_rd_stripe_issue``
(section 5.4.2). Three figures are lower by at most 0.003, which is 71 cycles
in the slowest case. The testbench stalls its consumers at random, so any shift
in response timing moves these figures by a few cycles either way. All 16 tests
of the testbench pass before and after. The top-level tests have not been run
on these changes, because the top-level simulator build was queued behind
other builds and did not start within the session.

5.4.2 Scan issue timing
~~~~~~~~~~~~~~~~~~~~~~~

The burst issue registers each segment on entry, so the gather line window and
the range join fall in different cycles. The read-ahead tile planner forms its
column items with the cursor arithmetic of ``opw_rd_stripe`` and passes them
through a two-entry register stage (``opw_fifo``) before they leave the unit.
Without that stage the item output arrived 193.4 ps too late for the output
delay of a unit port (``make synth-unit UNIT=opw_rd_stripe_issue``).

5.4.3 Gather timing
~~~~~~~~~~~~~~~~~~~

The gather forms the flag that a row spans two lines when the row address
enters its address queue, and keeps the flag in the queue entry. The column
width therefore ends at a flop and no longer reaches the chunk outputs. The pop
count of the last row of a tile is taken from one bit, whether the window
holds a second line past the row, because the window never holds more than two
lines. This removes the 58-bit subtract from the chunk outputs, and an
assertion checks the bit against the full difference in simulation. The worst
setup path of ``opw_rd_gather`` now runs from ``row_count_i`` to the list end
register (+169.6 ps, ``make synth-unit UNIT=opw_rd_gather``). The rd unit
testbench (``make -C dv/unit/rd run``) passes all 16 tests, and its rates and
cycle counts are the same as before the change.

5.4.4 Chain reads
~~~~~~~~~~~~~~~~~

Chain bursts use read ID 3 only, up to ``RdChainBursts`` (21) at a time, and
the memory returns them in request order. Their beats therefore skip the
reorder buffer. ``opw_rd_readout`` passes every ID 3 beat from its R capture
register to ``opw_rd_chain``, which names the burst from the head of the chain
metadata queue in ``opw_rd_track`` (21 entries), drops the beats of a dead job
and registers the rest into the chain response queue. The error flag of a beat
goes to the client with its data, and no job error is reported for it.

The AR arbiter counts chain bursts past the fourth against the bulk limit of
36, so the bulk clients keep at least 19. The chain stays one entry of the
control round-robin. The walker issues a burst only when its ring has room for
every line of it and takes every beat, so the response queue holds 8 entries
only for the unmatched scan, which keeps at most 8 single-beat chain reads in
flight and can stall on its output. The queue sits in ``opw_rd_chain`` and not
in ``opw_rd_deliver_bulk``, which is close to the 40,000-cell limit.

``opw_rd_track`` counts the bursts of each job from the AR grant to the
delivery or drop of the last beat, for job control, chain and bulk reads. The
scheduler holds the kill of an ended job and writes a completion record only
when the count of the job is 0 (``job_busy_o``).

The test ``test_rd_chain_bursts`` of the rd unit testbench runs 120 chain
bursts at 300 to 400 cycles of random latency beside two refill clients. The
memory model counts the bursts in flight and fails the test above 21 chain
bursts or, while no gather runs, above 36 bulk and shared chain bursts. It reached 21 chain bursts,
and a packet fetch issued under that load reached ARVALID in 2 cycles. An error
response on one chain beat reaches the client with the beat and reports no job
error, and a kill with 12 chain bursts on the port drops every later beat and
keeps the job busy until the last beat is back.

All 87 tests of the top-level list pass with these changes. They were run with
``dv/scripts/run_tests.sh`` on the simulator of ``make -f dv/test.mk sim``,
without the other unit testbenches of ``make test``, and the unit testbenches
of opw_rd, opw_sched and opw_hjoin pass as well. The dispatch figures stay at 9
cycles. test_join_dup_key_chain_area then ended OK after about 0.6 million
cycles, against about 1.0 million with one chain burst in flight, and the
chain writes of section 5.3 have since halved that again.

5.4.5 Read IDs of a gather
~~~~~~~~~~~~~~~~~~~~~~~~~~

Two earlier trials that lent idle read IDs to the gather let control reads wait
longer than the 600 cycles of ``test_rd_stalled_consumer``. The cause was the
AR eligibility, not the reorder slots or the read-out room. The lent IDs came
out of the bursts that the control IDs use past their first ones, and a
consumer that stopped, or refills and chain bursts that filled the pool, kept
them. Both cases were reproduced on this tree. With every control burst past
two fetches, two signal reads, one job-control read and one chain read drawn
from a pool of 58, and with every scan allowed 56 IDs, the column scan of
``test_rd_stalled_consumer`` held 56 IDs and the fetch and job-control reads
waited 615 and 654 cycles. With the same pool and only a gather allowed 56
IDs, a fetch of ``test_rd_chain_bursts`` waited 83 cycles for ARVALID behind
the chain and refill bursts.

The arbiter now keeps two counts. The pool of 36 holds the bulk bursts within
their caps and the chain bursts past the fourth, as before, so the control IDs
keep their 16, 4, 4 and 4 bursts whenever no gather borrows. The port count
holds every burst on the port, and for each control ID at least the bursts it
always keeps (two fetch, two signal, one job-control and one chain). A control
burst past its kept ones needs room in the port count. A gather past the scan
cap of 20 issues only while no refill request is waiting and the port count
has room, up to 56 IDs. ``opw_rd_track`` marks the IDs of scan bursts and
counts them on the port, and the scan bursts past 20 leave the pool count, so a
refill that asks again finds the pool as it left it. A packet fetch goes ahead
of the other control reads at the pick.

The two counts are sums of five registers, and compared in the pick cycle they
left ``opw_rd_ar`` at -129.4 ps from ``lent_i`` to ``grant_req_o``. The
comparisons are therefore registered, each against its limit and against its
limit less one, and the second is used in the cycle after a grant, whose burst
is not yet in the counts. A return is seen one cycle late, which only delays
the next grant. ``make synth-unit`` now gives ``opw_rd_ar`` 2,021 cells and
+305.0 ps, ``opw_rd_track`` 13,062 cells and +654.0 ps and ``opw_rd_readout``
27,411 cells and +198.0 ps, whose scan order queue now holds 56 entries.

The rd unit testbench (``make -C dv/unit/rd run``) passes all 18 tests. The
new ``test_rd_stalled_gather`` stops the consumer of a gather at 56 IDs and
then runs 40 reads of each control client (at most 600 cycles each) and a
refill, and then brings two signal reads onto the port beside a flowing gather
at its cap, at 300 cycles of latency, and issues fetches on the idle fetch ID.
Each fetch reached ARVALID 2 cycles after its request.

The table below gives the gather rates of the same run, at 300 cycles of read
latency and 5 percent stalls.

=====================================================  =====================  ===============
Case                                                   Rows a cycle           Before
=====================================================  =====================  ===============
Random rows of one 8-byte column (4,096 rows)          0.174                  0.063
Random rows of four 4-byte columns                     0.045                  0.016
Every row of one 8-byte column in order (32,768 rows)  0.708                  not measured
Scan of the same column                                6.593                  not measured
=====================================================  =====================  ===============

The random gather misses its target of 0.18 rows a cycle. In that run the
memory holds 53.6 bursts on average, each burst takes 301.4 cycles from AR to
its last beat, and an ID is held about 4 cycles more (1 from grant to AR, 2.7
from the last beat to its read-out pick and 1 for the registered release). The
row-ID list reads and the per-tile list output take 3 percent of the bursts,
and the first and last 300 cycles of the run hold fewer IDs. With 56 IDs this
bounds the rate near 0.178. The ordered gather reaches 10.7 percent of the
scan, because the row engine forms one row address and one chunk a cycle,
however many rows share a line, and a line change adds a drop chunk.

5.5 Synthesis front end
-----------------------

The slang front end of Yosys does not accept ``$onehot`` in synthesized logic.
The SEC-DED decoder used it and stopped every synthesis run until it was
replaced in the RTL. Assertions are ignored by the front end, so system
functions inside ``ifndef SYNTHESIS`` blocks are not affected.

5.6 Sort datapath
-----------------

The run generator, the key normalizer and the root of the merge tree are split
into layout units, and each parent only connects its units. The cycle timing
of every unit is unchanged by the split, and the unit testbenches give the same
rates as before it (3.96 records a cycle for the run generator, 4.00 rows a
cycle for the normalizer).

The units of ``opw_bsort`` are listed in the table below.

======================  ==============================================================
Unit                    Content
======================  ==============================================================
``opw_bsort_in``        Pass control, input assembly, the four lane-store RAMs and the
                        staging words of the two network halves
``opw_bsort_issue``     Pass issue, group credits, the even and odd holds, the final
                        compare-exchange layer and the order queue
``opw_bsort_net_lo``    Input register and the first five network stages (levels 1 and
                        2 and two stages of level 3)
``opw_bsort_net_hi``    The last five network stages (the last stage of level 3 and
                        level 4)
``opw_bsort_refine``    Tie-break rounds on the later key words
``opw_bsort_held``      Queue of long groups waiting for the tie-break rounds
``opw_bsort_out``       Group writer and half tokens
======================  ==============================================================

Both network units hold one ``opw_bsort_ranks``, a chain of
``opw_bsort_stage`` instances with the first stage index and the stage count
as parameters. ``opw_bsort_stage`` is one compare-exchange rank with its
register, and ``opw_bsort_net_lo`` adds its input register ahead of the chain.
A stage with its 1,200 flops comes to about 5,500
cells. With six stages and its input register ``opw_bsort_net_lo`` came to
40,824 cells after the stage chain moved to ``opw_bsort_ranks``, over the
limit, so the last stage of level 3 moved to ``opw_bsort_net_hi``
(``LoStages`` in ``opw_bsort_pkg``). Every stage keeps its register, so the
network timing is unchanged. The worst stage-to-stage path leaves +1,129.8 ps
at the slow corner, so two compare-exchange stages would fit between
registers and the network could drop about half of its flops. This has not
been done.

The group writer in ``opw_bsort_out`` fills the two area halves of the pass in
turn, and merge0 holds a half from its token until it frees it. The writer
reads the lines of a held half from the lane store ahead of the free. Each line
carries its half through the store read, the data stage and the five-entry line
queue, and the head of the queue waits while its half is held. The first write
of a half therefore leaves in the cycle after the free, three cycles earlier
than when the writer stopped before the store read. A token is sent only when
every line of its half has been accepted, so no line of a half handed to
merge0 is still queued (assertion ``token_after_lines``). With the half bits
and the gate the unit comes to 21,440 cells against 20,247 before, and its
worst path runs from ``group_i`` to ``group_ready_o`` (depth 16, +444.7 ps at
the slow corner, ``make synth-unit UNIT=opw_bsort_out``).

The unit testbench measures the run generator under the traffic of the top
level in two tests. Both drive four records a cycle and refuse 3 percent of the
scratchpad writes at random. In ``test_bsort_rate_merge0_paced`` a merge0 model
also merges one half at a time in 262 cycles, starting 40 cycles after its
token, and frees the half 24 cycles before that merge ends. The cycles in which
each stage held work it could not pass on are given in the table below for 32
halves of 16-byte records (``make -C dv/unit/bsort test``).

==========================  ========================  ==============================
Stage and cause             test_bsort_rate_refusals  test_bsort_rate_merge0_paced
==========================  ========================  ==============================
Input, staging half busy    224                       497
Issue, no group credit      2,232                     2,580
Issue, re-entry slot        820                       853
Writer, no order            25                        25
Writer, line queue full     257                       533
Writes, area half held      0                         249
Writes, bank refused        258                       285
Writes, no line queued      44                        44
Rate (records a cycle)      3.86                      3.74
==========================  ========================  ==============================

The network, the group queue and the lane store are never the limit. The input
waits only on the staging half, because the issue waits for a group credit,
which returns when the writer has issued the last line of a group. The writer
in turn waits only on bank refusals and on merge0. Every write cycle lost to
either is lost to the whole pipeline, because the writer has one port and
never writes faster than one line a cycle.

The units of ``opw_norm`` are listed in the table below.

======================  ==============================================================
Unit                    Content
======================  ==============================================================
``opw_norm_tile``       Pass control, tile assembly, the tile buffer RAMs, the row walk
                        and the row IDs
``opw_norm_col``        One key column (four instances): value windows, encoding and
                        byte placement for four rows, registered
``opw_norm_key``        Merge of the placed columns, record lanes and the group queue
``opw_norm_pack``       Dense lane packing into beats
======================  ==============================================================

A column unit registers its four value windows, the key settings and the null
bits on ``valid_i``, and encodes and places the key bytes in the next cycle
into its output register. The output register loads every cycle, because the
window register holds its rows until the next ``valid_i``. The column bytes
therefore reach ``opw_norm_key`` two cycles after the rows leave the tile
buffer, and ``opw_norm_key`` holds the row IDs, the row count and the last
flag for both cycles. The extra stage is counted in ``groups_held_o``, so the
issue credit of ``opw_norm_tile`` covers it with no change to the tile unit.
The rate of the normalizer is unchanged (section 4.1.2 gives the synthesis
result, and the rate runs of ``make -C dv/unit/norm`` give 4.00, 4.00 and
2.00 rows a cycle in 2,048 cycles each, the same as before the register).

Before the window register the column unit came to 36,917 cells and failed
setup by 55.8 ps on a path of depth 34 from ``offset_i`` through the value
window, the encoder and the byte placement into ``placed1_o``. With the
register it comes to 35,864 cells, of which 1,662 are flops, and its worst
path runs from ``offset_i`` through the value-window shifters into the window
register (depth 20, +566.7 ps at the slow corner).

The unit testbenches of ``opw_bsort``, ``opw_norm`` and ``opw_merge`` pass
after the split and after the changes to the network, the key column and the
leaf codes, with the rates given in the table below. Their mutant rows
(``make mutants``) are killed on these changes, except M18, which is proved
equivalent. With the area gate of the writer, the 23 ``test_sort_*`` rows of
dv/tests/tests.list pass at the top level, and perf_sort_long_keys gives the
same cycle counts as before it (1,124,516 for run generation and 268,460 for
the merge pass).

=======================================  ==================================  ====================================
Command                                  Result                              Rates
=======================================  ==================================  ====================================
``make -C dv/unit/bsort test``           27 passed, 0 failed                 3.96 records a cycle (16-byte), 3.86
                                                                             with bank refusals, 3.74 paced by
                                                                             merge0, 1.20 (32-byte slots), 0.78
                                                                             and 0.11 (80-byte slots, random and
                                                                             equal)
``make -C dv/unit/norm``                 57 passed, 0 failed, seeds 1 and 2  4.00, 4.00 and 2.00 rows a cycle
``make -C dv/unit/merge test``           44 passed, 0 failed                 3.64, 3.65 and 3.65 (sorted, reverse,
                                                                             equal), 3.70 and 0.81 (random, four
                                                                             keys), 0.74, 0.67 and 0.67 (64-byte)
=======================================  ==================================  ====================================

``opw_merge_root`` holds ``opw_merge_join`` (storage read selection, record
join, item queue and line release) and ``opw_merge_tie`` (the full-key compare
pipeline). The compare unit hands its storage read rows to the join unit, which
places them on storage copies 1 and 2.

The leaf code unit ``opw_merge_lcode`` failed setup by 81.8 ps on a path from
``slot_lanes_i`` through 25 cells to ``line_codes_o``, from port to port. It now
takes the slot size from its own register, which is safe because the slot
size is fixed for a whole pass, and an assertion checks that it never changes
while a line is in the code stages. The keys of the records that start in a
line are selected from registered data only, and the open key, the one record
that waits for the line before from storage, is selected by the registered
lane of its start. The line codes still leave two cycles after the line is
stored, so ``opw_merge_fetch`` is unchanged. The worst path now runs from
``line_odd_data_i`` through the open key and its offset-value code to
``line_codes_o`` (depth 17, +208.2 ps at the slow corner), and the unit comes
to 22,135 cells against 25,266 before.

5.6.1 Long keys
~~~~~~~~~~~~~~~

A group of keys over 8 bytes takes the tie-break rounds only when two of its
records share an 8-byte prefix. The merge layer hands every long group to
``opw_bsort_refine``, which checks the prefixes of adjacent ranks in one cycle
and sends the order of a group without ties straight to the order queue. Long
groups follow each other through the network like short ones, so the network
no longer holds one long group at a time. A pass of the rounds carries the
``again`` bit of ``net_tag_t`` through the network, so that its result returns
to the rounds and not to the group queue. The two halves of a long group are
issued back to back once both are staged, because a pass of the rounds between
them would overwrite the low hold.

A group that leaves the merge layer while the rounds are busy, or while an
earlier group waits, is queued with its order, its padding bits and its first
lane-store row in ``opw_bsort_held`` (eight entries, bounded by the group
credits). When the rounds
take it, they read the first key word of every record again from the lane
store and check it for ties as above. The first store row of each group in the
network is queued in ``opw_bsort_issue`` for the same reason, because several
long groups can now be in the network at once.

Three changes shorten the rounds themselves.

* A round whose new word splits no segment leaves the order unchanged, so the
  group goes on to the next word without a pass through the network. Only a
  word that splits a segment is sorted.
* A store read returns a whole 16-byte lane, so a round on an even word also
  keeps the odd word of the same lane for every rank. The next round takes it
  from there in one cycle, unless a sort has moved the ranks in between. The
  labels of that round are set again from the segment starts.
* The group writer holds its line issue while the rounds read the lane store,
  because the rounds of the next group are what the writer waits for.

With the queue of waiting groups and the kept odd words inside it,
``opw_bsort_refine`` came to 42,470 cells (+375.9 ps at the slow corner, ``make
synth-unit UNIT=opw_bsort_refine``), over the limit of the layout units, so the
queue moved into its own unit ``opw_bsort_held``. After the move the unit comes
to 33,962 cells (+331.8 ps). ``opw_bsort_held`` itself has not been
synthesized. ``opw_bsort_issue`` comes to 34,007
cells (+466.0 ps) and ``opw_bsort_out`` to 21,308 cells (+497.2 ps).

The rates of the run generator for 80-byte slots before and after these
changes are given in the table below (``make -C dv/unit/bsort test``).

======================  ==============================  ======  =====
Keys (64 bytes)         Test                            Before  After
======================  ==============================  ======  =====
Random                  test_bsort_rate_k64             0.78    0.76
All equal               test_bsort_rate_k64_equal       0.11    0.39
Mixed, see below        test_bsort_rate_k64_mixed       \-      0.39
Common 32-byte prefix   test_bsort_rate_k64_prefix32    \-      0.44
======================  ==============================  ======  =====

The 32-byte slots of 20-byte random keys go from 1.20 to 1.81 records a cycle
(``test_bsort_rate_k20``). In the mixed keys of
``test_bsort_mixed_prefix_k64`` and ``test_bsort_mixed_prefix_k20`` every
fourth row shares one prefix and differs later, every fourth row is one whole
key, and the other rows have prefixes of their own, so every group holds both
tied and distinct prefixes. Random 64-byte keys lose about 2 percent, because
the low half of a long group now waits for its high half.

At the top level, run generation of perf_sort_long_keys takes 450,041 cycles
against 1,124,516 before (0.44 records a cycle, 49.1 percent of the write port
at 72-byte records, ``build/verif/obj/Vopw_tb_top +test=perf_sort_long_keys
+timeout=50000000``), and its merge pass 267,706 cycles (82.6 percent). The
target of 75 percent is missed. Keys that share their first 32 bytes, as in
perf_sort_long_keys, tie in every group, so every group still takes the
rounds. Such a group reads three lanes of
every record from the lane store (24 read cycles) and passes through the
network once more, about 60 cycles in all, while the writer needs 40 read
cycles of the same store port for the 40 lines of the group. The rounds handle
one group at a time. Both the single store read port and the one group in the
rounds bound the rate near 0.5 records a cycle for these keys. A second read
port of the lane store for the rounds and a second group register, so that the
reads of one group overlap the network pass of the next, would be needed to
reach 75 percent of the write port.

5.6.2 Stage counts of run generation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench binds a stage monitor (``dv/tb/opw_tb_stages.sv``) to
``opw_bsort`` and to every ``opw_merge``. With ``+stage_counts`` it counts each
cycle of an active run-generation pass at the input of the bitonic network and
at the root output of merge0 by cause, and prints the counts at the end of the
run. The monitor only reads signals, and perf_sort_1m and perf_merge_skewed
give the same cycle counts with it as without it. The counts below were
taken on the tree before the changes of section 5.6.1, with the command below
for perf_sort_1m and the same command with ``+test=perf_merge_skewed``.

::

    build/verif/obj/Vopw_tb_top +test=perf_sort_1m +timeout=50000000 +stage_counts

The cycles of each cause are given in the table below.

=============================================  ============  =================
Stage and cause                                perf_sort_1m  perf_merge_skewed
=============================================  ============  =================
Network input, a pass issued                   131,072       131,072
Network input, waiting for a group             61,177        66,778
Network input, writer held for a half          27,861        29,610
Network input, writer refused by a bank        2,348         1,584
Network input, order queue full                79,151        71,139
Input refused, staging half busy               38,853        37,427
Writer, lines written                          262,144       262,144
Writer, line refused by a bank                 7,551         4,347
Writer, line held until merge0 frees its half  31,333        33,111
merge0 root, busy                              263,168       263,168
merge0 root, output back-pressure              3,122         2,759
merge0 root, waiting for a group               32,542        26,774
merge0 root, start of a set                    3,105         7,554
merge0 root, leaf reads refused by a bank      9             21
merge0 root, leaves waiting for data           140           477
Run generation (cycles)                        310,443       309,119
=============================================  ============  =================

The writer and the input of the run generator both move one line (four
16-byte records) a cycle, and the input waits only when the writer waits, so
every writer stall is a lost input cycle. The stalls of the writer (38,884 and
37,458 cycles) match the refused input cycles. The largest cause is the wait
for merge0 to free an area half, about 31 cycles a half, while merge0 in turn
waits about 32 cycles a half for the token of the next half. The two halves of
the area are therefore a loop with a period of about 295 cycles a half against
the 256 cycles of one line a cycle. Bank refusals of the writer come second.
The root of merge0 is busy for 257 cycles a half, at almost four records a
cycle, so the tree is not the limit. About 9,000 cycles of each run follow the
last input, while merge1 merges the last run.

5.7 Filter
----------

The filter comes to about 239,800 cells, against the 90,000 cells that the
architecture sets for it, with 36,605 cells in the front end, 14,877 in the
column route and 23,534 in each of the eight evaluators (``make synth-unit
UNIT=opw_filt_front``, ``UNIT=opw_filt_route`` and ``UNIT=opw_filt_eval``).
The registers of the front end described below took it from 32,275 cells to
50,074, over the 40,000 cells of a layout unit, so its column intake was moved
into a unit of its own, ``opw_filt_route``. The figures of the runs are listed
in the table below. The first three rows predate the split port budgets of
section 3.1.

================  ==========  ===========  ======================
Unit              Cells       Macros       Setup slack (WC)
================  ==========  ===========  ======================
opw_filt_front    32,275      12           +59.8 ps
opw_filt_eval     23,534      19           +252.8 ps
opw_filt          213,552     164          -184.1 ps
opw_filt_front    50,074      12           +33.1 ps, split budgets
opw_filt_front    36,605      12           +177.4 ps, split budgets
opw_filt_route    14,877      none         +388.2 ps, split budgets
================  ==========  ===========  ======================

The whole filter (``make synth-unit UNIT=opw_filt``) maps to fewer cells than
the sum of its units, 213,552 against 220,547, because logic is optimized
across the unit ports. That run failed by 184.1 ps, from ``col_i`` through the
column match of the front end into the beat queue count of an evaluator,
because the column beat crossed the front end from port to port. The front end
has since been changed so that none of its paths runs from an input port to an
output port, and the whole filter has not been synthesized again.

Every port of the front end that faces another layout unit now ends at a
register. A column beat from the scan enters a two-entry queue and is then
offered to the normalizer, or to the record packer of a record scan, and,
placed in lanes, to a stage register of its evaluators. Each side takes the
beat in its own cycle, and the beat leaves the queue once both have it. No
beat enters the queue while the program loads. The masks of the evaluators
enter a one-entry register each before the AND/OR tree, the program responses
enter a one-entry register before the load, and kept records leave through a
two-entry queue. A pass ends when its last record leaves that queue. The
selects of the record path, which engine takes the records and whether they
come from the normalizer or the record packer, moved into the front end from
``opw_top`` and from the record demultiplexer ``opw_sched_route``, which is
gone. The front end copies both selects from the scheduler a cycle late, which
is safe because they change only between passes, and two assertions check
that no beat is offered across a change. The evaluators take the flush a cycle
after the front end, and the front end ignores their masks in that cycle. The
program load holds the operator and chunk count of the predicate that it
loads, so that the entry lookup no longer reaches the evaluator RAM ports.

The front end holds the command, the program load, the mask registers, the
AND/OR tree and the record path from the record select to the engine select.
``opw_filt_route`` holds the column queue, the offer of each beat to the
normalizer or the record packer, the lane placement and the evaluator stage.
Both units face the scan, the evaluators and each other only through
registers, and no path runs from an input port to an output port of either.
The route needs the pass state for every column handshake, so it keeps its own
copy of that state. The copy takes the command, the job kill and the record
source from the ports of the filter, and the load results, the predicate
presence and the kept records from the front end, all of which are registered
there, and it follows the front end cycle for cycle. The signals that cross
from the front end to the route are listed in the table below. None goes the
other way, and no register was added on the column or record path.

==================  =====================================================
Signal              Use in the route
==================  =====================================================
``pred``            Column of every predicate, for the beat targets
``present``         Predicates of the pass, for the pass-all case
``load_done``       End of the program load
``load_status``     Result of the load, for the reject-all case
``load_busy``       End of the drain after a kill
``rec_o.eop``       End of the pass, with the record valid and ready
``rec_valid_o``     End of the pass
==================  =====================================================

Two paths of the front end were changed after the split, neither of which
moves a beat or a record by a cycle. The record queue, the record packer and
the kept-record queue are held in flush while the front end is idle, rather
than flushed by the command that starts a pass, because records only move in
a pass. The load selects the evaluator RAMs from a one-hot copy of its
predicate index, so that the index flops, which also address the entry and
constant lookups, no longer reach the write and read enables through a chain
of buffers.

The changes add one cycle to the column path and one to the record path, and
the rate tests of the unit testbench lose 1 to 4 cycles of about 1,050. The
rates before and after are listed in the table below (``make -C dv/unit/filt
test``, 343 passed before and after).

==================================  ==========  ==========
Rate test (rows a cycle)            Before      After
==================================  ==========  ==========
rate_1_predicates_same_column       3.91        3.90
rate_2_predicates_own_columns       3.88        3.86
rate_4_predicates_own_columns       1.97        1.97
rate_8_predicates_same_column       3.91        3.90
rate_8_predicates_own_columns       0.99        0.99
rate_8_predicates_narrow_columns    3.86        3.84
rate_no_filter                      3.93        3.93
rate_one_predicate                  3.91        3.89
rate_two_predicates                 3.88        3.86
rate_string64                       0.87        0.87
==================================  ==========  ==========

The front end places the values of every evaluated beat lane by lane, once for
all predicates, from the width held for the beat's column. Value 4g+i of a
beat of values up to 8 bytes goes to byte g times the width of lane i, and a
lane holds 23 bytes. A beat of longer values has beat bytes 16i to 16i+22 in
lane i. An evaluator therefore takes a group of four values, or one 8-byte
chunk of a long value, with one shift of less than 16 bytes a lane. Each
evaluator keeps its own beat queue in register-file macros, because up to
eight columns are evaluated at the same time and every evaluator works
through its beats at its own rate.

Each lane compares its normalized value with all sixteen constant slots at
once for an IN, and with two fixed slots for the other operators. The load
writes every short constant word into the evaluator row as it arrives, c0 of
a compare into every even slot below 8 and c1 of a RANGE into every odd one,
so lane i always reads slots 2i and 2i+1 and needs no select. The four-step
search that this replaces needed a slot select per lane in each step, and the
selects of the third and fourth steps alone cost more cells than the sixteen
equality compares. The compare takes one stage after the lane shift, where
the search took four, and the load no longer assembles a row of 1,024 flops
before it writes it. The constants of an IN must still be in order, because
the order is checked by the program load (Opuwo-DBA Interface Specification,
section 9.4).

A compare predicate on a string longer than 8 bytes takes a beat that holds a
single value whole, in one cycle. This covers every string of 33 bytes or
more and any other beat that carries one value. Lane i compares chunks 2i and 2i+1 of
the value with its two ordered comparators, the load writes chunk j of c0 into
slot j, and the lane results are combined in the next stage with lane 0 first.
Chunks past the last chunk of the constant count as equal, and the front end
clears the beat bytes after the value, so the compare is exact for every
width. An IN or RANGE on a long string, and a beat that holds several long
values, still go value by value through the constant RAM at 8 bytes a cycle.
That path now pops its beat one cycle after its last result, so that the
constant RAM read no longer reaches the queue pointers in the same cycle.

The unit testbench (``make -C dv/unit/filt test``) gives 343 passing tests,
the 280 before and 63 compares of long strings that agree up to a random
length, and the same or fewer cycles for every rate test. A 64-byte string
predicate (rate_string64) rose from 0.49 to 0.87 rows a cycle. The target of
0.9 rows a cycle is above what that test can reach, because each tile of 64
rows sends 8 beats of its 8-byte key column ahead of the 64 beats of the
string column, and 64 rows in 72 beats is 0.889 rows a cycle.

The 90,000-cell budget is missed for two reasons that the layout does not
change. Eight predicates of four lanes compare every value with sixteen
constants of 64 bits, and each evaluator holds those constants in 1,024 flops.
The lane shift of each evaluator (4,556 cells in the last breakdown) is needed
once for every column that is evaluated in the same cycles, and eight columns
are evaluated together at 3.86 rows a cycle in
rate_8_predicates_narrow_columns. A beat store held once in the front end
would still need eight such shifts, so it would move these cells rather than
remove them.

5.8 Merge refill
----------------

The refill of a merge pass from memory failed setup by 1,740.4 ps in its first
synthesis run (106,977 cells). The worst path ran from ``pool_pop_leaf_i``
through the shared chunk count, which was summed through all 32 leaves in
turn. At most one leaf frees a chunk and one leaf takes a chunk in a cycle, so
the count now moves by those two terms only. The run advance of the issuing
leaf and the next list head of the popping leaf are also formed once, rather
than in every leaf. The unit then met setup (+17.5 ps, ``make synth-unit
UNIT=opw_merge_refill``), and the merge unit testbench gave the same 44
results and cycle counts as before the change.

As one unit the refill came to 101,235 cells, of which 15,878 were flops,
because the runs of all 32 leaves, the staged keys, the chunk lists of the
128 KiB pool, the in-flight list and the beat buffer were all held in flops.
``opw_merge_refill`` is now a wrapper of the four layout units in the table
below.

==========================  ===================================================
Unit                        Contents
==========================  ===================================================
``opw_merge_refill_issue``  Current run of every leaf, held chunks of every
                            leaf and the shared count, favored leaf, burst
                            choice and request register
``opw_merge_refill_next``   Next run of every leaf
``opw_merge_refill_lists``  Free list, chunk list of every leaf, next chunk,
                            line count and landed flag of every chunk
``opw_merge_refill_land``   In-flight list, beat buffer, response phase and
                            staged key of every leaf, scan for the smallest
                            staged key
==========================  ===================================================

The split adds no register, and every burst, landing and favored leaf falls in
the same cycle as before. The held chunk counts and the favored leaf are
registered in the issue unit, so the burst choice starts from flops of its own
unit. A run is accepted only while its leaf has no next run, and a waiting
next run is taken over only when the issuing leaf ends its run, so the next-run
unit hands the issue unit the next run of the issuing leaf alone. Every leaf
forms its run end from its own line count. The merge unit testbench (``make
-C dv/unit/merge test``) gives the same 45 results and cycle counts after each
step.

The arrays stay in flops. None of them holds more than 4,096 bits, the size
above which the RAM wrappers place a macro, so a wrapper would also build it
from flops. The current and next runs together (6,400 bits) would take a macro,
but the choice reads the run of the issuing leaf in the cycle in which it picks
the leaf, to size the burst and to end the run, so a registered read would
move every refill request one cycle later.

The synthesis figures of the four units (``make synth-unit UNIT=<module>``)
are given in the table below.

==========================  ========  ======  ===========
Unit                        Cells     Flops   WC slack
==========================  ========  ======  ===========
``opw_merge_refill_issue``  31,187    3,744   +431.3 ps
``opw_merge_refill_next``   17,429    3,200   +722.9 ps
``opw_merge_refill_lists``  30,570    3,623   +391.5 ps
``opw_merge_refill_land``   31,764    5,589   +276.0 ps
==========================  ========  ======  ===========

With the next runs inside, the issue unit came to 44,697 cells and failed
setup by 268.3 ps. After the split it still failed by 175.7 ps (33,819
cells) from the current run of a leaf through the burst choice and the run
end of the issuing leaf to ``key_clear_o``, 33 levels deep. Forming the key
clear of an ending run in the landing unit instead moved the worst path to
``issue_first_o`` (32,211 cells, -233.1 ps), so that change was not kept.

The burst choice now starts from flags that are registered together with the
state they stand for. They are listed in the table below.

==================  ========================================================
Flag                Meaning
==================  ========================================================
``held_low_q``      The leaf holds fewer than ``OwnChunks`` (2) chunks
``shared_room_q``   The shared count is below its 64 chunks
``favored_mask_q``  The favored leaf, one-hot
``above_q``         The leaves above the last issuing leaf
==================  ========================================================

A valid current run always has lines left, because every accepted run has
lines and the last burst ends the run, so the valid bit stands for the want of
the leaf and no line count is compared in the choice. The round-robin search
takes the lowest set bit of the masked and of the open request through a
prefix OR of five levels, and the one-hot pick selects the run fields of the
issuing leaf. Assertions check every flag against the state it stands for and
the current run against its line count. The choice and every burst fall in
the same cycle as before, and the merge unit testbench gives the same 45
results and cycle counts. The unit now meets setup by 431.3 ps (31,187 cells),
and its worst path runs from ``run_leaf_i`` to ``key_clear_o``, from port to
port, 15 levels deep.

``opw_merge_refill_lists`` had 21.5 ps of margin on the pop of a pool line,
which chained the head chunk of the popping leaf, the line count of that chunk
and a compare into the chunk counts. Every leaf now keeps the line count of
its head chunk and a flag for the last line of that chunk, and every chunk
keeps the line count of the chunk linked behind it, written with the link. A
pop frees the head chunk when the flag of its leaf is set, and the new head
takes the count stored with the link. An assertion checks the count and the
flag of every listed leaf against the line count given at issue.

5.9 Merge fetch
---------------

As one unit, the leaf fetch of a merge tree came to 279,445 cells with 33,821
flops (``make synth-unit UNIT=opw_merge_fetch``, 29 minutes), seven times the
limit of a layout unit. It failed setup by 84.4 ps from ``from_memory_i``
through the leaf pick to ``pool_pop_leaf_o``. ``opw_merge_fetch`` now only
instantiates one ``opw_merge_fetch_issue`` and eight ``opw_merge_fetch_group``
units, and its ports are unchanged.

Each group holds four leaves with their current and next runs, line plans,
code rings, front codes and emitters. The tree reads the front codes of every
leaf at once, so they stay in flops, and they make up about three quarters of
the 4,171 flops of a group. The issue unit holds the leaf pick, the scratchpad
request register, the read tags, the drain after a flush and the code RAM with
its fill pick. It takes the eligibility and the line plan of every leaf from
the groups and returns the pick, the returning line and the code fill.

The runs also stay in flops. A run moves from the next to the current register
when the current one ends, and several leaves with empty runs can end them in
the same cycle, so a register file with one read port would delay the closing
of their sets.

The results of the split are listed in the table below.

=========================  ========  =====  ======  ==========  ===================================================
Unit                       Cells     Flops  Macros  WC slack    Worst path
=========================  ========  =====  ======  ==========  ===================================================
``opw_merge_fetch_issue``  6,883     477    8       +311.0 ps   ``fill_want_i`` through the fill pick to the
                                                                code RAM read address
``opw_merge_fetch_group``  29,355    4,171  none    +588.4 ps   ``line_valid_i`` to ``code_to_ram_o``
=========================  ========  =====  ======  ==========  ===================================================

Both figures come from ``make synth-unit UNIT=<module>`` at the layout
configuration. The pick searches for the lowest eligible leaf above the last
pick, or for the lowest eligible leaf when there is none above it, which is the
order of the former walk from the last pick. The code fills use the same
search. Each group takes the slot size from its own register, because from the
port it would start a path through the lane masks to the plan outputs. The
slot size is fixed for a pass, and an assertion checks that it does not change
while a leaf holds a run.

The merge unit testbench gives the same 45 results and cycle counts as before
the split (``make -C dv/unit/merge test``), among them 3.72 records a cycle
for the merge of random 16-byte records and 0.74 for 64-byte keys.

The line plan of a leaf took the general remainder ``small_mod``, a chain of
eight compare and subtract steps, both for the start lanes and for the phase
of the next line. The lane offsets within a line are at most three and a
record holds one to five lanes, so the group now forms both for that range
alone, and compares the lane count with the offset plus the record size
instead of subtracting first. An assertion checks the plan against
``small_mod``. The issue unit finds the lowest eligible leaf through a prefix
OR and selects the plan and the pool line of the picked leaf as a one-hot
mask, in the same order as before. Before these changes the group met setup by 51.4 ps (32,073
cells) from the phase of a leaf run through its line plan to ``plan_o``, and
the issue unit by 294.3 ps (7,940 cells) from ``eligible_i`` through the pick
to ``pool_pop_leaf_o``. The merge unit testbench gives the same 45 results
and cycle counts after the changes of sections 5.8 and 5.9.

The wrappers ``opw_merge_fetch`` and ``opw_merge_refill`` were not
synthesized whole. The paths between their units were summed from the unit
netlists instead, with the arrival at the output of one unit and the delay
from the input to the flop of the next, as listed in the table below.

=========================================================  ==========  ===========
Path                                                       Sum         Cycle left
=========================================================  ==========  ===========
Issue pick of the refill to the chunk links of the lists   1,704.3 ps  +113.2 ps
Pool line pick of the fetch issue into the plan select     not summed  \-
Pool pop: ``pool_avail_o`` of the lists, the fetch pick    1,991.5 ps  -201.2 ps
and ``pool_pop_leaf_o``, the pop of the lists              and more
=========================================================  ==========  ===========

The pool pop does not close in one cycle at the top level. The lists give
``pool_avail_o`` at 529.1 ps, the fetch issue takes 670.8 ps from
``eligible_i`` to ``pool_pop_leaf_o`` and the lists take 791.6 ps from
``pool_pop_leaf_i`` to the head of a leaf list, before the eligibility
gate of the fetch group is counted. The pop also reaches the held counts of
the refill issue unit (656.0 ps from ``pool_pop_leaf_i``). It is not
registered yet, because a pop applied one cycle late leaves the pool line of
the popped leaf stale for a pick in the next cycle.

5.10 Hash-join units
--------------------

The Bloom filter of 4 Ki bits is split by its top index bit into two halves,
each a layout unit with its own 2 Ki flops and four read selects, and the probe
takes the OR of the two hits. As one unit the filter came to 43,282 cells, and
each half now comes to 21,698 cells (+521.2 ps).

The eight bucket read ports of the probe moved from ``opw_hjoin_probe_read``
into two instances of ``opw_hjoin_probe_ports``, four ports each. Every port
keeps its response queue on register files behind a two-beat output stage
(16 beats since section 5.10.2, eight at the split, when one port came to
5,932 cells). The upper half also holds the
port that the chain walker and the match-bit reads share, and the lower half
drives its side outputs low. ``opw_hjoin_probe_read`` keeps the dispatch, the
window of 16 probe groups and the 80 key compares of 64 bits. It came to
74,824 cells with the ports and now comes to 18,058 cells. The split adds no
register, so every path between the two units is the one that ran inside
``opw_hjoin_probe_read`` before.

``opw_hjoin_probe_emit`` failed setup by 353.1 ps from ``join_type_i`` through
the four pick stages of the output beat to ``load_ecc_o``. A group is done
when the picks take every item left, which is decided now from the count of
registered items, the pending chain item and the free output, and an
assertion checks this against the picks. The next path ran from
``chain_base_i`` through the 64-bit address add of the chain walker to
``chain_rd_req_o`` (-196.6 ps). ``opw_hjoin_walk`` now forms the burst address
when it loads the request, and an assertion checks the registered address
against the chain base while the request waits.

The hash-join unit testbench (``make -C dv/unit/hjoin test``) gives the same
101 results and cycle counts after each of these changes.

``opw_hjoin_probe_emit`` and ``opw_hjoin_probe_confirm`` now only instantiate
layout units, which are listed in the table below.

===========================  ===========================================================
Unit                         Content
===========================  ===========================================================
``opw_hjoin_probe_pick``     Emit order of the loaded group, the four picks of a beat,
                             the chain walk control, the output valid and the match-bit
                             marker
``opw_hjoin_probe_beat``     Probe and build rows of the loaded group and two record lanes
                             of the output beat (two instances)
``opw_hjoin_walk``           Overflow chain walk
``opw_hjoin_probe_chain``    Full-key compare of the chain matches of long keys, with
                             their position queue
``opw_hjoin_probe_issue``    Long-key ring, compare issue at the window head and the
                             confirm queue
``opw_hjoin_probe_compare``  Full-key compares of long probe keys and the results of the
                             confirm head
===========================  ===========================================================

Most of the 119,372 cells of the emit unit were in its output beat, where each
of the four picks selected a 128-bit record among 40 items, with a port
multiplexer in front of every slot item. Each pick now names the port and
slot of its build row as a one-hot vector, so a record lane selects one of the
32 port slots directly. The record lanes are split over two instances of
``opw_hjoin_probe_beat``, and each holds its own copy of the 2,048 bits of
group rows. The picks are formed from the registered items alone and gated by
the free output afterwards, so the output ready does not run through the four
pick stages. No register is added, and every cycle of the emit order is as
before.

The compare of long-key chain matches keeps its own compare port and its key
queue. That queue is now 16 deep, so it maps onto register files, while the
credit of the compare still holds it to eight keys, and an assertion checks
that the key of every arriving line is at the queue head. The confirm unit is
split between the key ring with the confirm queue and the compare with the
result collection of the confirm head.

Every unit of the two wrappers meets setup at the slow corner as synthesized
(section 4.1.2). At the split the tightest was ``opw_hjoin_probe_pick``
(+136.3 ps), on the port path from ``join_type_i`` through the picks to
``pick_count_o``, and section 5.10.2 gives its current figure. The emit
units came to 94,215 cells in all at the split (the pick unit, two beat
units, the walker at 21,050 cells from its earlier run and the chain compare),
against 119,372 before. With the walker's ring in RAM (section 5.10.1) the
walker comes to 13,439 cells, so the emit units now come to 86,604. The confirm units come to 47,923 cells, about as before, because the
split divides the unit without removing logic. The chain compare holds eight
more 64x64 register files for its key queue.

The hash-join unit testbench (``make -C dv/unit/hjoin test``) gives 114
passed and 0 failed after the split, with the same cycle counts as before it.
Its measured runs are given in the table below. The hash-join rows of the
mutant table keep their verdicts (``UNITS=hjoin dv/mutants/run``, four killed
and M34 waived). No top-level test has been run on the split.

===========================  ====================================  ===================
Run                          Cycles                                Rate
===========================  ====================================  ===================
``rate_uniform_small``       8,192 probes in 5,328 cycles          1.54 probes a cycle
``rate_zipf_small``          8,192 probes in 4,176 cycles          1.96 probes a cycle
``chain_rate_equal_keys``    30,000 pairs in 11,186 cycles         2.68 pairs a cycle
``rate_long_9_nullable``     4,000 probes in 109,710 cycles        0.04 probes a cycle
``memory_chain_bursts``      920 chain lines in 60 requests,       \-
                             4,755 cycles
===========================  ====================================  ===================

``opw_hjoin_build`` is a wrapper of three layout units along its pipeline,
which are listed in the table below.

========================  ==========================================================
Unit                      Contents
========================  ==========================================================
opw_hjoin_build_read      Read issue, the two bucket read ports with their response
                          queues, and the pending-insert queue
opw_hjoin_build_slot      Table of bucket lines in flight, slot choice, chain
                          placement and the cache of four chain lines
opw_hjoin_build_write     Line write queue, scratchpad and memory line writes, table
                          initialization and pass control
========================  ==========================================================

As one unit the build came to 128,502 cells and failed setup by 1,042.7 ps
from the pending-insert queue through the slot choice of a bucket line to the
line write queue, 56 levels deep. The slot choice now takes three stages. In
the lookup stage the head of the pending-insert queue is compared with the
line numbers of the table, and the entry found is read from one of two
16-entry register-file copies of the table, one for each candidate bucket. In
the choice stage the bucket is chosen by occupancy and the tuple is put in its
lowest free data slot. In the placement stage a tuple for a full bucket is put
in a chain line, the chain cache is updated and the writes are queued.
``opw_hjoin_build_slot`` now meets setup by 138.3 ps with 19 levels, from the
placement stage to the write push.

An insert in the choice stage takes a line held in the placement stage, or the
line that the last insert left, ahead of the table entry and the scratchpad
data. A table entry clears every older entry of its line when it is written,
so at most one entry matches and no priority pick is needed. Every line carries
its slot use (which slots hold data and whether slot 3 holds a link), so a
forwarded line is not decoded again. A full bucket forwarded from the placement
stage takes its new link from the line that the last insert left, because the
link is set only in the placement stage. Assertions check that the slot use
matches the line and that at most one table entry matches.

The hash-join unit testbench (``make -C dv/unit/hjoin test``) gives the same
114 results after the split. Its build figures before and after the split are
listed in the table below. The probe figures are unchanged.

=======================================  ==============  ==============
Case                                     Before split    After split
=======================================  ==============  ==============
rate_uniform_small, build of 8,192       11,893 cycles   12,970 cycles
rate_zipf_small, build of 8,192          12,433 cycles   12,749 cycles
chain_rate_equal_keys, build of 600      1,080 cycles    1,082 cycles
memory_chain_bursts, whole join          4,755 cycles    4,688 cycles
=======================================  ==============  ==============

The equal-key build with its chain on chip takes the two cycles of the added
stages, and the join with its chain in memory is 67 cycles shorter. The two
random builds take 9.1 and 2.5 percent more cycles. Their keys come from the
random stream of the testbench after the functional tests, whose memory model
draws from the same stream every cycle, so a test that changes length changes
the keys of every later case. The two runs therefore do not build the same
keys, and no run on the same keys has been made, so a drop of the build rate
is not ruled out.

5.10.1 Chain walk in memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``opw_hjoin_walk`` keeps up to ``RdChainBursts`` (21) memory bursts in flight
and a ring of 16 lines for each of them (336 lines). The ring entries (match
bits, link, error flag and the three row IDs, 230 bits) sit in one
``opw_ram_1r1w`` of 512 entries that is read one pop ahead, with a bypass for
an entry written in the cycle of its read. No entry holds its line number.
Each request leaves its first line and line count in two queues of 21 entries,
one read by the arrivals and one by the use, and the line number of the head
follows from the use queue. The head has arrived when the arrival point has
passed its request, or when the beat of its line has come in the request that
is arriving, which is decided from the ring positions alone.

A burst is issued only when the ring has room for all of its lines and the use
queue has room for the request. The line count of a memory request comes from
the block position of the needed line, which is the sum of chain_base bits 9
to 6 and the low four bits of the line number, so the first burst ends at its
aligned 1 KiB block and every later one is a whole block. An assertion checks
that no request leaves its block. The error flag of a memory line is kept in
its entry and raises ``mem_error_o`` only when the line is used. The walk then
drains like any other walk that ends.

The walker keeps the line number of that line, and the probe forms its address
from the chain base, so the error log holds the address of the used line. The
unmatched pass of a right outer join counts its memory lines as they arrive,
which is their issue order on read ID 3, and logs the address of a bad line in
the same way.

5.10.2 Probe order and deferred chain walks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A probe of an 8-byte key whose bucket links to a chain hands the walk to a
queue in ``opw_hjoin_probe_pick`` and no longer holds up the probes behind it.
The queue holds a request (key, the two links, probe row ID and whether a
bucket matched) for every walk that has not left, 56 on register files, so a
group never waits for the walker to take a request. A group that waited for
the walker could keep the probes from reaching the limit of the oldest walk
while the walker waited for that walk to leave. The walker takes the requests
in order, and the matches of each chain line and the end of each walk go into
a result queue of eight entries. A walk starts only while the result queue has an entry free for its
end, and a chain line is taken only while one more is free.

The results of a walk leave in a fixed place of the output, just ahead of the
first record of the probe 48 places later in input order, or at the end of the
pass when fewer probes follow. The order of the records therefore depends only
on the input, as a resumed pass needs when it drops the records already
written (Opuwo-DBA Interface Specification, section 13.2). Each probe still
emits its bucket matches first and its chain matches after them. A walk
leaves its fallback record of a left outer, semi or anti join with its
results. Long keys keep the walk in place, because their chain matches need
the full-key compare of ``opw_hjoin_probe_chain``.

Every walk in the queue keeps the sequence number of the first probe that may
not pass it, its limit. A group whose lanes reach past the limit of the oldest
walk is not followed by the next group until those results have left, so at
most 52 walks are waiting and every sequence distance fits in 8 bits. The two
oldest limits are held in registers and the rest in a queue of 54 entries, so
the late lanes of the loaded group are registered and known in the cycle they
apply, whichever limit is current. Assertions check the room of the queues,
that a late lane always has a walk waiting, and that the results of a walk
never leave in a cycle with picks. The pick takes registered copies of the
join type and the key length, which settle before a pass starts, so the input
delay of those ports does not run through the picks.

The bucket read ports of the probe now keep up to four reads queued, where
they kept two, and 16 responses, where they kept eight. A queued read holds
only its line and job. With eight responses a port could hold only eight
groups in flight, against a round trip of about eight cycles without bank
conflicts, so the credit rather than the window of 16 groups set the rate.
The 16 responses of a port fit the same 12 register files of 32 entries as
eight did.

The synthesis figures of the changed units are listed in the table below
(``make synth-unit``). The pick unit gave 33,349 cells and +242.2 ps with a
request queue of four entries in flops, before the queue grew to 56 entries on
register files.

=========================  ========  ==========  ===============  ============
Unit                       Cells     Macros      WC setup slack   Before
=========================  ========  ==========  ===============  ============
``opw_hjoin_probe_pick``   31,932    5           +249.4 ps        13,170 cells
``opw_hjoin_probe_beat``   14,382    none        +1,083.7 ps      14,478 cells
``opw_hjoin_probe_ports``  27,401    48          +705.4 ps        24,284 cells
=========================  ========  ==========  ===============  ============

A first run of the pick unit failed setup by 62.9 ps from ``join_type_i``
through the picks to ``pick_count_o``, before the command fields were
registered in it.

The hash-join unit testbench (``make -C dv/unit/hjoin test``) gives 137
passed and 0 failed, the 122 checks from before and 15 new ones that the
record order of every join type with chain walks in memory is the same with
and without stalls. The rate runs count where the cycles of a short-key
probe pass go. Their counts before and after the change are listed in the
table below, for the default run, whose keys depend on the length of the
earlier tests (section 5.10).

===========================  ===========  ===========  ===========  ===========
Cycles of the probe pass     Uniform,     Uniform,     Zipf,        Zipf,
                             before       after        before       after
===========================  ===========  ===========  ===========  ===========
Group loaded                 2,048        2,048        2,048        2,048
Chain walk                   2,339        1,098        296          164
Beat full                    363          228          52           77
Bucket data                  564          43           1,149        470
No input and other           15           15           15           15
Whole pass                   5,333        3,436        3,564        2,778
Probes a cycle               1.54         2.38         2.30         2.95
===========================  ===========  ===========  ===========  ===========

Output back-pressure, a full window, a full request queue and a port without
a response credit took no cycle. The walker remains the limit of the uniform
run. It was busy for 2,453 of the 3,436 cycles with 232 walks of about 10.6
cycles each, and the 1,098 cycles counted as chain walk are groups that wait
at the limit of a walk that has not ended. The rate runs on the same keys
(``+perf_only``) are listed in the table below.

=======================  ================  ================
Run (+perf_only)         Before            After
=======================  ================  ================
rate_uniform_small       5,510 cycles      3,528 cycles
rate_zipf_small          3,909 cycles      2,762 cycles
rate_long_9_nullable     110,004 cycles    110,015 cycles
=======================  ================  ================

The long-key run is 11 cycles slower, although its walks are unchanged. Its
cause has not been found. The other runs of the default testbench are
shorter than before: chain_rate_equal_keys 11,138 cycles (11,186),
memory_chain_bursts 3,723 cycles (3,782) and memory_chain_rate 8,407 cycles,
0.711 lines a cycle (8,498 cycles). At the top level the probe phase of
perf_join_probe takes 91,405 cycles for 262,144 probes (2.87 probes a cycle,
against 1.87 before) and that of perf_join_probe_zipf 86,926 cycles (3.02,
against 2.22), both from ``make -f dv/test.mk perf``.

5.10.3 Long-key fingerprints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slot of a key longer than 8 bytes now holds the hash H of the whole key in
its key field, where it held key bytes 0 to 7 (Opuwo-DBA Interface
Specification, section 12.5). ``opw_hjoin_hash`` puts H in place of the first
key word of the record in the stage after the hash, so the build, the bucket
compare of the probe, the chain tags and the chain walks on chip and in memory
all take the fingerprint from the record without a change of their own. The
unmatched pass and the row fetch read only the tuple index and are unchanged.

The full-key compare of ``opw_hjoin_verify`` still compares words 1 to 8 only.
H is a bijection of the key fold, and the fold is a bijection of word 0 once
the other words are fixed, so equal H and equal words 1 to 8 give equal keys.
The fold of two different keys can still be equal, which is why the compare
runs on every fingerprint match. Keys of equal H are made in the hash-join unit
testbench (long_fingerprint_twins, every join type) and in
test_join_long_fingerprint_twins, and a compare that skips word 1 fails all five
unit cases.

With a fingerprint match rare outside true matches, the record unpacker became
the limit of a 64-byte key probe. It took a beat only with room for four lanes
in its buffer of eight, so an 80-byte record of five lanes left every other
cycle and the probe stayed at 0.44 probes a cycle. The buffer now holds 12
lanes, and the records arrive at the 0.8 a cycle that four lanes a beat allow.
The short-key runs of ``+perf_only`` give the same cycle counts as before
(3,528 and 2,762 cycles), because the buffer only takes input earlier. The
synthesis figures are in section 4.1.

The new unit case rate_long_64_prefix_16 builds 8,192 distinct 64-byte keys
that share their first 16 bytes and probes them with 8,192 keys of the build
side, with four lanes in every input beat. Its figures are listed in the table
below (``make -C dv/unit/hjoin test``).

==========================  ====================  ====================
Run                         Before                After
==========================  ====================  ====================
rate_long_64_prefix_16      65,620 cycles, 0.12   12,582 cycles, 0.65
rate_long_9_nullable        110,015 cycles, 0.04  103,955 cycles, 0.04
==========================  ====================  ====================

The 9-byte case stays at 0.04 probes a cycle because its keys take only 256
values, so every probe meets about eight duplicates and walks their chain one
full-key compare at a time. In the 64-byte case 214 probes walk a chain, each
walk taking about 18 cycles during which no probe is loaded for emission,
about 3,800 of the 12,582 cycles.

At the top level, perf_join_probe_long_prefix of ``make -f dv/test.mk perf``
joins 64 Ki build and 256 Ki probe rows of distinct 64-byte keys that share
their first 16 bytes. The build side is above the on-chip limit of 13,107
tuples, so the JOIN is partitioned, and the rate is taken over the cycles in
which the hash-join engine runs a probe pass. The probe passes take 401,401
cycles for 262,144 probes (0.65 probes a cycle, target 0.5), and the whole job
takes 1,478,339 cycles with the two partitioning passes of each side.

5.11 Partitioner scatter
------------------------

5.11.1 Staging ring
~~~~~~~~~~~~~~~~~~~

The staging area of a partition is the largest power of two of lines, up to
128, that the scratchpad area holds for it once the area is shared out by 2^p.
A burst takes at most 16 of those lines, so a partition stages up to eight
bursts in a ring. With the areas that the scheduler assigns, a partition has a
ring of eight 1 KiB bursts up to p = 3, four at p = 4, two at p = 5 and one
from p = 6 up. The state of a partition holds the ring line of its current
burst, which is always a multiple of the burst size, and a flush moves it on
to the next burst of the ring. The bursts written to memory are unchanged.
They hold up to 16 lines from the start of the partition and end at every
4 KiB page.

A line is written into a ring slot only when no queued flush still has to
read that slot. The flush queue of ``opw_part_out`` holds 32 flushes and
compares the partition, the ring line and the slot of the line that each bank
is about to stage with every entry and with the flush that arrives in the
next cycle. With a ring of two or more bursts a match occurs only when a
partition wraps around its ring before its oldest flush has been read. A
single burst per partition behaves as before, and its next line waits for the
read of its slot. The queue was four entries deep before. With 16 entries the
unit testbench gave 3.45 records a cycle at p = 6, where all 64 partitions
complete their first burst within a few hundred cycles. The 32 entries and
their compares take ``opw_part_out`` from 12,295 to 33,702 cells.

5.11.2 Port registers
~~~~~~~~~~~~~~~~~~~~~

A bank hands each staging line, with the flush that it completes, to a
register of its own instead of waiting for the grant of the shared port in
the cycle of the append. The register is free again in the cycle in which the
port takes it, so a bank that stages a line every cycle keeps that rate. The
port grants a line only while its scratchpad write register is free and a
flush only while the flush queue has a place for it. The granted flush is
registered in ``opw_part_port`` at the unit boundary and enters the flush
queue of ``opw_part_out`` one cycle later, which keeps a place for it. The
flush waits for its last staging write as before, and a write that is
accepted in the cycle of the push clears that wait.

The port is the limit of the scatter. A line holds four 16-byte records, so
four records a cycle need a staging write in every cycle. Before the port
registers, a bank whose line was not granted held its whole append stage, and
the dispatch stopped as soon as one bank queue was full.

5.11.3 Results
~~~~~~~~~~~~~~

The scatter rates of the partitioner unit testbench (``make -C dv/unit/part
test``, 6,000 records of 16 bytes, no stalls, 1 MiB of staging area) are
listed in the table below. The rates before the ring come from the same
testbench run on the RTL before the changes of sections 5.11.1 and 5.11.2.
The testbench fails a uniform case below 3.6 records a cycle. Skewed keys
draw one of 1,024 keys with a weight of 1 / (i + 1).

=====================  ==================  ==================
Keys                   Before the ring     After
=====================  ==================  ==================
Uniform, p = 10        3.62                3.85
Uniform, p = 9         3.62                3.76
Uniform, p = 8         3.52                3.67
Uniform, p = 7         3.56                3.73
Uniform, p = 6         2.99                3.73
Uniform, p = 5         3.16                3.83
Uniform, p = 4         3.15                3.97
Uniform, p = 3         3.30                4.00
Uniform, p = 2         3.12                3.98
Uniform, p = 1         3.33                4.00
Skewed, p = 10         3.65                3.69
Skewed, p = 4          3.02                3.91
Skewed, p = 1          3.18                4.00
=====================  ==================  ==================

The top-level runs of 1 Mi records in hash mode (``make -f dv/test.mk perf``,
perf_partition_p1 and perf_partition_p10) are timed from the first read of the
scatter scan to the last partition write, so they include the read latency
and the final flushes. At p = 1 the scatter takes 282,731 cycles (3.71
records a cycle). At p = 10 it takes 312,839 cycles (3.35 records a cycle),
below the target of 3.6. The scheduler gives each partition 1 KiB of staging
at p = 10, so a partition has a single burst, and its next line waits for the
read of its flush, which can stand behind up to 31 other flushes of 16 lines.
The stall cycles of the banks were not counted in the top-level run. The
rate cases of the unit testbench do not show the effect, because none of
their 6,000 records fills a partition twice at p = 10, so the testbench adds
a case at p = 4 with one burst a partition (256 lines of area, W refused in 5
percent of cycles). It scatters 3.37 records a cycle, against 3.97 with the
ring. In a separate run of such a case with a bank monitor that is not kept
in the testbench, the eight banks stood blocked on a staged slot for 900
bank cycles with one burst a partition and for 10 with two (3.26 and 3.96
records a cycle). Two bursts a partition at p = 10 would need the whole 2 MiB
scratchpad.

The synthesis results are listed in the table below. Every run is ``make
synth-unit UNIT=<module>`` at the layout configuration.

==========================  ========  ===========  ====================================================
Run                         Cells     WC slack     Worst path
==========================  ========  ===========  ====================================================
Wrapper before the changes  274,869   -436.7 ps    ``page_base_i`` to ``flush_o``, across the units
Wrapper before the ring     268,197   -139.3 ps    State RAM read of a bank through the flush decision,
                                                   the grant and the flush select to ``flush_o``, 30
                                                   levels
Wrapper after the changes   285,599   +368.6 ps    ``kill_i`` through the append decision of a bank to
                                                   its run register, 21 levels
``opw_part_bank``           32,398    +516.9 ps    Bank queue head to the queue count
``opw_part_port``           6,142     +613.3 ps    ``flush_ready_i`` through the grant to ``grant_o``
``opw_part_out``            33,702    +350.0 ps    Flush queue head through the slot compares to
                                                   ``hazard_o``
==========================  ========  ===========  ====================================================

Before the ring, the wrapper failed because the path from the state read of a
bank through the flush decision, the grant and the flush select to
``flush_o`` took 1,590 ps, of which 218 ps was the read of the register file.
The changes of section 5.11.2 end that path at the port register of the bank.
The earlier changes to the same path are listed below. They kept every flush,
write and grant in its cycle.

* Every bank copies the stage shift, the ring shift, the area base and the
  page base of the pass into flops, and an assertion checks that they do not
  change while the bank holds a run.
* The staged count of a partition is always below its burst size, so the next
  line completes the burst when it reaches either the burst size or the end of
  the output page. The bank decides this from the staged count and the sum of
  the page base, the line and the staged count, without forming the cap, and
  an assertion checks the decision against the cap.
* The forward match of the state and buffer RAMs is registered when a run
  moves into the append stage, so the select no longer waits for a partition
  compare behind the RAM read. An assertion checks the flag against the
  compare.
* The port finds the grant through a prefix OR over the requests above the
  last grant and selects the line, data and flush of the granted bank as a
  one-hot mask.

5.12 Reset and flush distribution
---------------------------------

The full-size run of section 4.1.1 failed on two nets that leave one module
and reach thousands of flops in others: the reset of ``opw_rst_sync`` and the
flush of the ``opw_merge`` wrapper. Before placement such a net is driven by
one small cell across the module boundary. Both now end at a register inside
each layout unit, so the high fanout stays inside one unit's own netlist,
where ``make synth-unit`` already times it.

Every layout unit, and every wrapper that holds flops of its own, takes the
synchronized reset on ``rst_sync_ni`` and passes it through ``opw_rst_pipe``.
The pipeline has ``RstPipeStages`` flops (2, set in ``opw_pkg``) with an
asynchronous clear, and its output is also gated by its input, so every unit
is held in reset as soon as the block reset is asserted. The pipeline output
keeps the name ``rst_ni`` inside the unit, so the flops of the unit and the
library parts it instantiates are unchanged. A wrapper without flops passes
``rst_sync_ni`` through, and the submodules of a layout unit take the unit's
own ``rst_ni``. Every pipeline sees the same input and has the same depth, so
the whole block leaves reset in one cycle. The top-level testbench binds a
check to every ``opw_rst_pipe`` that compares its output with the release
that the Opuwo-DBA Interface Specification, section 3.2, gives.

A flush or kill that crosses a unit boundary arrives on a port with the
suffix ``_next_i`` and is registered once at the unit input, under its old
name, so the unit applies it one cycle after its source. The table below
lists the signals that are distributed this way.

==============================  ==========================================  =========================================
Signal                          Source                                      Registered in
==============================  ==========================================  =========================================
``job_kill`` (job mask)         ``opw_sched_table``                         Every unit that reads it, the wrappers
                                                                            ``opw_merge`` and ``opw_hjoin``, and
                                                                            each write stream, which indexes it by
                                                                            its own job
``dead_jobs`` (job mask)        ``opw_rd`` (errored jobs or killed jobs)    ``opw_rd_client``, ``opw_rd_chain``
Merge flush                     ``opw_merge`` (command or kill)             Every merge layout unit
Run generator flush, clear      ``opw_bsort_in`` (kill, drain or start)     The other run generator units
and start
==============================  ==========================================  =========================================

The flushes and kills that a layout unit derives for its neighbours inside
the filter, the normalizer, the partitioner, the hash join and the scan of
``opw_rd`` are not registered yet, and reach the neighbours in the cycle in
which they are formed. Each is formed from the registered job mask inside
its own unit, so its fanout starts at a unit boundary but is not cut there.
Registering the normalizer flush in ``opw_norm_key`` and ``opw_norm_pack``
was tried and failed the ``rec_only_when_active`` assertion of
``opw_norm_tile`` in test_queue_abort_with_barrier_waiting and
test_join_abort_at_chain_write, because the tile ends its pass in the cycle
of the kill while the packer still offers a record in the next cycle. The
filter flush was taken back with it before it had been run at the top level.

The merge wrapper keeps its own flops in step with its units. It sends the
units the flush of a new command or of a kill taken from the unregistered
job mask, applies its own copy of that flush a cycle later, and passes a
load state between the command and the first cycle of the pass, so that no
set, leaf or fetch run reaches a unit in the cycle in which the unit applies
the flush of the command.

A kill carries the index of the job it ends, because the job mask is
registered whole and each unit selects the bit of the job it works on. A unit
therefore never applies the kill of one job to the next job that it takes. In
addition ``opw_sched_table`` keeps a killed job in its running or pass-done
phase until its kill has been on ``job_kill_o`` for a cycle, so the engines
of that job are given to another job only after the kill has passed their
input register. The scheduler unit testbench checks every hand-over of an
engine from a killed job (``test_abort_engines_next_job`` and a monitor on
every engine command), and ``opw_sched`` asserts that no completion record is
requested while the kill of its job is still in the input register of
``opw_wr``.

With the reset pipeline and the registered inputs, ``make synth-unit``
gives 1,613 cells and +436.0 ps for ``opw_merge_out`` (1,606 cells and
+437.2 ps before) and 24,393 cells and +574.1 ps for ``opw_sched_table``
(23,942 cells and +566.2 ps before). The other units of section 4.1.2 and
the full-size design have not been synthesized again with these changes.
