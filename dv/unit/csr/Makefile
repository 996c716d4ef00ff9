# =============================================================================
# Makefile : Register slave unit testbench
# =============================================================================

ROOT      := $(abspath ../../..)
BUILD     := $(ROOT)/build/unit/csr
VERILATOR ?= verilator
SEED      ?= 1

# File lists are relative to the repository root, where Verilator runs
SOURCES := rtl/lint_waivers.vlt -f rtl/opw_lib.f \
           rtl/csr/opw_csr.sv dv/unit/csr/opw_csr_tb.sv
VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 --output-groups 0 \
           --top-module opw_csr_tb -o sim

.PHONY: run clean

run:
	@rm -rf $(BUILD) && mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/obj $(SOURCES) \
	  > $(BUILD)/build.log 2>&1 || { cat $(BUILD)/build.log; exit 1; }
	$(BUILD)/obj/sim +verilator+seed+$(SEED) | tee $(BUILD)/sim.log
	@grep -q '^PASS' $(BUILD)/sim.log

clean:
	rm -rf $(BUILD)
