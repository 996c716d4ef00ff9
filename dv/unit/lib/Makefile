# =============================================================================
# Makefile : Common library unit testbench
# =============================================================================

ROOT      := $(abspath ../../..)
BUILD     := $(ROOT)/build/unit/lib
VERILATOR ?= verilator
SEED      ?= 1

# File lists are relative to the repository root, where Verilator runs
SOURCES := rtl/lint_waivers.vlt -f rtl/opw_lib.f \
           $(patsubst $(ROOT)/%,%,$(wildcard $(ROOT)/dv/unit/lib/lib_*.sv)) dv/unit/lib/opw_lib_tb.sv
MACROS  := -DOPW_ASAP7_MACROS $(patsubst $(ROOT)/%,%,$(wildcard $(ROOT)/rtl/lib/macros/*.sv))
VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 --output-groups 0 \
           --top-module opw_lib_tb -o sim

.PHONY: run clean

# Behavioural RAMs, then the ASAP7 macro models
run:
	@rm -rf $(BUILD) && mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/model $(SOURCES) \
	  > $(BUILD)/model.build.log 2>&1 || { cat $(BUILD)/model.build.log; exit 1; }
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/macro $(MACROS) $(SOURCES) \
	  > $(BUILD)/macro.build.log 2>&1 || { cat $(BUILD)/macro.build.log; exit 1; }
	$(BUILD)/model/sim +verilator+seed+$(SEED) | tee $(BUILD)/model.log
	$(BUILD)/macro/sim +verilator+seed+$(SEED) | tee $(BUILD)/macro.log
	@grep -q '^PASS' $(BUILD)/model.log && grep -q '^PASS' $(BUILD)/macro.log

clean:
	rm -rf $(BUILD)
