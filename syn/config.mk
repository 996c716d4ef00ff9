# =============================================================================
# config.mk : Shared OpenROAD flow settings for every layout unit
# =============================================================================

# syn.mk passes OPW_ROOT, DESIGN_NAME and OPW_CFG (default or layout).

# =============================================================================
# Design
# =============================================================================

export PLATFORM         = asap7
export SDC_FILE         = $(OPW_ROOT)/syn/constraint.sdc

# Sources: the full list for opw_top, otherwise the package, the library, the
# unit folder (opw_spm_bank reads rtl/spm) and a layout wrapper if one exists
OPW_LIST = $(addprefix $(OPW_ROOT)/,$(shell grep -v '^ *\(//\|#\|$$\)' $(1)))

ifeq ($(DESIGN_NAME),opw_top)
export VERILOG_FILES = $(filter-out %/macros/%,$(filter %.sv,$(call OPW_LIST,$(OPW_ROOT)/rtl/opw.f)))
else
OPW_UNIT_DIR         = $(word 2,$(subst _, ,$(DESIGN_NAME)))
OPW_LIB_FILES        = $(call OPW_LIST,$(OPW_ROOT)/rtl/opw_lib.f)
OPW_UNIT_FILES       = $(wildcard $(OPW_ROOT)/rtl/$(OPW_UNIT_DIR)/*.sv)
OPW_WRAPPER_FILES    = $(wildcard $(OPW_ROOT)/syn/wrappers/$(DESIGN_NAME).sv)
export VERILOG_FILES = $(OPW_LIB_FILES) $(filter-out $(OPW_LIB_FILES),$(OPW_UNIT_FILES)) \
                       $(OPW_WRAPPER_FILES)
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export VERILOG_DEFINES    = -D OPW_ASAP7_MACROS

# slang ignores the override on a top without Cfg (the library wrapper)
ifeq ($(OPW_CFG),layout)
export VERILOG_TOP_PARAMS = Cfg opw_pkg::OpwLayoutCfg
else
export VERILOG_TOP_PARAMS = Cfg opw_pkg::OpwDefaultCfg
endif

# An empty adder map leaves adders to ABC with the rest of the logic
export ADDER_MAP_FILE :=

# The full-size design is several million cells when flat. Identical module
# copies are merged after elaboration and every module is kept, so each unique
# module is mapped once. The hook sets the keep attribute itself, because
# SYNTH_HIERARCHICAL would run the coarse passes twice on the whole design.
ifeq ($(DESIGN_NAME),opw_top)
export SYNTH_CANONICALIZE_TCL = $(OPW_ROOT)/syn/dedupe.tcl
endif

# =============================================================================
# Macros
# =============================================================================

OPW_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 \
             fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25    \
             fakeram7_64x28 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(OPW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(OPW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

# =============================================================================
# Corners
# =============================================================================

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2

# The 2048x39 macro is 167 um tall, so a core that holds it is mostly empty
ifeq ($(DESIGN_NAME),opw_lib_layout)
export CORE_UTILIZATION   = 12
endif

# The bank slice holds 32 macros of 8 x 42 um for 6,000 cells, and its 1,069
# pins need under 110 um of perimeter, so the macros set its core. The lower
# utilization leaves channels between them for the 512 data pins each way.
ifeq ($(DESIGN_NAME),opw_spm_bank)
export CORE_UTILIZATION   = 30
endif

# A request slice has 3,367 pins, mostly write data, for 673 um2 of cells.
# At two M4 or M5 tracks a pin they need 323 um of perimeter, and 8 percent
# gives about 380 um.
ifeq ($(DESIGN_NAME),opw_spm_request)
export CORE_UTILIZATION   = 8
endif

# The queue core has 6,636 pins, mostly the per-queue state, error and
# pending vectors. At two tracks a pin they need about 640 um of perimeter,
# and 18 percent gives about 650 um. Its global route ends with overflow
# beside the packet buffer macros (1,674 tracks in all after five congestion
# iterations, 629 after thirty), which is left to the detailed router. The
# timing repair of the global route step is skipped, because each of its
# incremental routes iterated on that overflow for over an hour, and so is
# its antenna repair, after which the parasitics estimate found no global
# route.
ifeq ($(DESIGN_NAME),opw_cmdq_core)
export CORE_UTILIZATION        = 18
export GLOBAL_ROUTE_ARGS       = -congestion_iterations 5 -congestion_report_iter_step 5 -verbose \
                                 -allow_congestion
export PRE_GLOBAL_ROUTE_TCL    = $(OPW_ROOT)/syn/grt_allow_congestion.tcl
export SKIP_INCREMENTAL_REPAIR = 1
export SKIP_ANTENNA_REPAIR     = 1
endif

# Reset recovery and removal are timed from clock tree synthesis on
export PRE_CTS_TCL        = $(OPW_ROOT)/syn/reset_timing.tcl

# =============================================================================
# Machine
# =============================================================================

# The machine is shared with other builds, so at most three threads
OPW_NPROC        := $(shell nproc 2>/dev/null || echo 1)
export NUM_CORES := $(shell n=$(OPW_NPROC); echo $$(( n < 3 ? n : 3 )))
