# =============================================================================
# syn.mk : Synthesis and layout targets on OpenROAD-flow-scripts
# =============================================================================

OPW_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
BUILD_DIR ?= $(OPW_ROOT)/build/syn
UNIT      ?=

ifeq ($(strip $(FLOW_HOME)),)
$(error FLOW_HOME must point to the flow folder of OpenROAD-flow-scripts)
endif

# One ORFS work folder per unit and configuration
orfs = $(MAKE) --no-print-directory -C $(FLOW_HOME)         \
         DESIGN_CONFIG=$(OPW_ROOT)/syn/config.mk           \
         OPW_ROOT=$(OPW_ROOT) DESIGN_NAME=$(1) OPW_CFG=$(2) \
         WORK_HOME=$(BUILD_DIR)/$(1)_$(2)

report = $(call orfs,$(1),$(2)) run                            \
           RUN_SCRIPT=$(OPW_ROOT)/syn/report.tcl             \
           RUN_LOG_NAME_STEM=opw_report_$(3)                 \
           OPW_STAGE=$(3)                                     \
           OPW_REPORT_FILE=$(BUILD_DIR)/$(1)_$(2)/$(3)_summary.txt

.PHONY: synth synth-unit sweep pnr pnr-report layout-table clean-unit check-unit

# =============================================================================
# Synthesis
# =============================================================================

synth:
	$(call orfs,opw_top,default) synth
	$(call report,opw_top,default,synth)
	cat $(BUILD_DIR)/opw_top_default/synth_summary.txt

synth-unit: check-unit
	$(call orfs,$(UNIT),layout) synth
	$(call report,$(UNIT),layout,synth)
	cat $(BUILD_DIR)/$(UNIT)_layout/synth_summary.txt

# =============================================================================
# Port budget sweep
# =============================================================================

# Every layout unit takes its reset through its own opw_rst_pipe. OpenROAD
# links one design a session, so the sweep runs in the OpenSTA binary of the
# same installation, which links each unit in turn.
OPW_LAYOUT_UNITS := $(sort $(basename $(notdir \
                      $(shell grep -l 'opw_rst_pipe u_rst_pipe' $(OPW_ROOT)/rtl/*/*.sv))))
SWEEP_UNITS      ?= $(OPW_LAYOUT_UNITS)
SWEEP_NETLIST    ?= $(BUILD_DIR)/opw_top_default/results/asap7/opw_top/base/1_2_yosys.v
SWEEP_FILE       ?= $(BUILD_DIR)/opw_top_default/sweep.txt
OPW_STA          ?= $(FLOW_HOME)/../tools/install/OpenROAD/bin/sta

sweep:
	@test -f $(SWEEP_NETLIST) || { echo "$(SWEEP_NETLIST) missing, run make synth"; exit 1; }
	$(call orfs,opw_top,default) run RUN_SCRIPT=$(OPW_ROOT)/syn/sweep.tcl \
	  RUN_LOG_NAME_STEM=opw_sweep OPENROAD_EXE=$(OPW_STA) OPW_NETLIST=$(SWEEP_NETLIST) \
	  OPW_UNITS="$(SWEEP_UNITS)" OPW_SWEEP_FILE=$(SWEEP_FILE)
	cat $(SWEEP_FILE)

# =============================================================================
# Layout
# =============================================================================

pnr: check-unit
	$(call orfs,$(UNIT),layout) finish
	$(call report,$(UNIT),layout,final)
	cat $(BUILD_DIR)/$(UNIT)_layout/final_summary.txt

# Summary of a finished layout again, and the table of every summary
pnr-report: check-unit
	$(call report,$(UNIT),layout,final)
	cat $(BUILD_DIR)/$(UNIT)_layout/final_summary.txt

layout-table:
	python3 $(OPW_ROOT)/syn/layout_table.py $(BUILD_DIR)

clean-unit: check-unit
	rm -rf $(BUILD_DIR)/$(UNIT)_layout

check-unit:
	@test -n "$(UNIT)" || { echo "UNIT=<module> is required"; exit 1; }
