# =============================================================================
# Makefile : opw_cmdq unit testbench
# =============================================================================

ROOT      := $(abspath ../../..)
BUILD     := $(ROOT)/build/unit/cmdq
VERILATOR ?= verilator
SEED      ?= 1

SOURCES := rtl/lint_waivers.vlt -f rtl/opw_lib.f $(patsubst $(ROOT)/%,%,$(sort $(wildcard $(ROOT)/rtl/cmdq/*.sv))) \
           dv/unit/cmdq/opw_cmdq_tb.sv
# -O1 halves the compile time of the Verilator runtime against the default -Os,
# and the testbench runs for a few thousand cycles only.
VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 --output-groups 0 \
           -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" \
           --top-module opw_cmdq_tb +incdir+dv/unit/cmdq -o sim

.PHONY: run clean

run:
	@rm -rf $(BUILD) && mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --Mdir $(BUILD) $(SOURCES) \
	  > $(BUILD)/build.log 2>&1 || { cat $(BUILD)/build.log; exit 1; }
	$(BUILD)/sim +verilator+seed+$(SEED) | tee $(BUILD)/sim.log
	@grep -q ' 0 failed' $(BUILD)/sim.log

clean:
	rm -rf $(BUILD)
