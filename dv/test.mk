# =============================================================================
# test.mk : Top-level and unit tests of Opuwo-DBA
# =============================================================================

VERILATOR ?= verilator
PYTHON    ?= python3
CC        ?= gcc
BUILD_JOBS ?= 2

BUILD     ?= build/verif
OBJ       ?= $(BUILD)/obj
SIM       := $(OBJ)/Vopw_tb_top
CASES     ?= $(BUILD)/cases
LOGS      ?= $(BUILD)/logs
MODEL_LIB := $(BUILD)/libopw_model.so

RTL_LIST  := rtl/opw.f
RTL_FILES := $(filter %.sv %.v,$(shell cat $(RTL_LIST) 2>/dev/null))
TB_FILES  := dv/tb/opw_tb_pkg.sv dv/tb/opw_tb_if.sv dv/tb/opw_tb_env.sv dv/tb/opw_tb_mem.sv \
             dv/tb/opw_tb_top.sv
C_FILES   := dv/model/opw_model.c dv/tb/opw_tb.c
C_HEADERS := dv/model/opw_model.h dv/tb/opw_tb.h
UNIT_DIRS := $(sort $(wildcard dv/unit/*))

# Random initial state at run time needs X values to be randomized at build time.
# The generated model is compiled at -O1, which takes less time than the default -Os.
VFLAGS := --binary --timing --assert -j $(BUILD_JOBS) --top-module opw_tb_top \
          -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" \
          --x-assign unique --x-initial unique --timescale 1ns/100ps \
          -Wno-fatal -Wno-lint -Wno-style \
          +incdir+dv/tests -Mdir $(OBJ) -o Vopw_tb_top \
          -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb"

# =============================================================================
# Targets
# =============================================================================

.PHONY: test perf cases perf-cases sim

test: sim cases
	CASES=$(CASES) dv/scripts/run_tests.sh $(SIM) dv/tests/tests.list dv/tests/known_issues.list \
	  $(LOGS) $(UNIT_DIRS)

perf: sim perf-cases
	CASES=$(CASES) dv/scripts/run_tests.sh $(SIM) dv/tests/perf.list dv/tests/known_issues.list \
	  $(LOGS)

sim: $(SIM)

$(SIM): $(RTL_LIST) $(RTL_FILES) $(TB_FILES) $(wildcard dv/tb/*.sv) $(C_FILES) $(C_HEADERS) $(wildcard dv/tests/*.svh)
	@command -v $(VERILATOR) >/dev/null || { echo "verilator not found"; exit 1; }
	@test -f $(RTL_LIST) || { echo "$(RTL_LIST) missing"; exit 1; }
	$(VERILATOR) $(VFLAGS) -f $(RTL_LIST) $(TB_FILES) $(C_FILES) >$(BUILD)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/build.log; exit 1; }

$(MODEL_LIB): dv/model/opw_model.c dv/model/opw_model.h
	@mkdir -p $(BUILD)
	$(CC) -O2 -shared -fPIC -o $@ dv/model/opw_model.c

# Tables are generated at test time and cross-checked against NumPy
cases: $(MODEL_LIB)
	$(PYTHON) dv/scripts/gen_table.py --out $(CASES) --model $(MODEL_LIB) --group test

perf-cases: $(MODEL_LIB) cases
	$(PYTHON) dv/scripts/gen_table.py --out $(CASES) --model $(MODEL_LIB) --group long
	$(PYTHON) dv/scripts/gen_table.py --out $(CASES) --model $(MODEL_LIB) --group perf

$(SIM) $(MODEL_LIB): | $(BUILD)/.dir
$(BUILD)/.dir:
	@mkdir -p $(BUILD) && touch $@
