# =============================================================================
# cover.mk : Functional coverage run of the top-level test list
# =============================================================================

VERILATOR  ?= verilator
PYTHON     ?= python3
BUILD_JOBS ?= 2
JOBS       ?= 2
LIST       ?= dv/tests/tests.list

BUILD     := build/cover
OBJ       := $(BUILD)/obj
SIM       := $(OBJ)/Vopw_tb_top
DATA      := $(BUILD)/data
LOGS      := $(BUILD)/logs

RTL_LIST  := rtl/opw.f
RTL_FILES := $(filter %.sv %.v,$(shell cat $(RTL_LIST) 2>/dev/null))
TB_FILES  := dv/tb/opw_tb_pkg.sv dv/tb/opw_tb_if.sv dv/tb/opw_tb_env.sv dv/tb/opw_tb_mem.sv \
             dv/tb/opw_tb_top.sv
C_FILES   := dv/model/opw_model.c dv/tb/opw_tb.c

# The same build as the test target, with the covergroups of opw_tb_cover
VFLAGS := --binary --timing --assert -j $(BUILD_JOBS) --top-module opw_tb_top \
          -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" \
          --x-assign unique --x-initial unique --timescale 1ns/100ps \
          -Wno-fatal -Wno-lint -Wno-style --coverage-user +define+OPW_TB_COVER \
          +incdir+dv/tests -Mdir $(OBJ) -o Vopw_tb_top \
          -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb"

# =============================================================================
# Targets
# =============================================================================

.PHONY: coverage cover-sim

# Failing tests are counted by the test run, and the report still follows
coverage: cover-sim
	$(MAKE) -f dv/test.mk cases BUILD=$(BUILD)
	rm -rf $(DATA) && mkdir -p $(DATA)
	COVER_SIM=$(SIM) COVER_DATA=$(DATA) CASES=$(BUILD)/cases JOBS=$(JOBS) \
	  dv/scripts/run_tests.sh dv/scripts/cover_sim.sh $(LIST) \
	  dv/tests/known_issues.list $(LOGS); \
	status=$$?; \
	$(PYTHON) dv/scripts/coverage_report.py --exclusions dv/tests/coverage_exclusions.list \
	  $(DATA)/*.dat && exit $$status

cover-sim: $(SIM)

$(SIM): $(RTL_LIST) $(RTL_FILES) $(TB_FILES) $(wildcard dv/tb/*.sv) $(C_FILES) $(wildcard dv/tb/*.h) \
        $(wildcard dv/model/*.h) $(wildcard dv/tests/*.svh)
	@command -v $(VERILATOR) >/dev/null || { echo "verilator not found"; exit 1; }
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) -f $(RTL_LIST) $(TB_FILES) $(C_FILES) >$(BUILD)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/build.log; exit 1; }
