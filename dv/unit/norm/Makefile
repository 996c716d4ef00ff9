# =============================================================================
# Makefile : Key normalizer unit testbench
# =============================================================================

ROOT      := $(abspath ../../..)
BUILD     := $(ROOT)/build/unit/norm
VERILATOR ?= verilator
SEEDS     ?= 1 2

# File lists are relative to the repository root, where Verilator runs
SOURCES := rtl/lint_waivers.vlt -f rtl/opw_lib.f \
           rtl/norm/opw_norm_pkg.sv rtl/norm/opw_norm_tile.sv rtl/norm/opw_norm_col.sv \
           rtl/norm/opw_norm_key.sv rtl/norm/opw_norm_pack.sv rtl/norm/opw_norm.sv dv/unit/norm/tb_norm.sv
VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 --output-groups 0 \
           --top-module tb_norm -o sim

.PHONY: run clean

run:
	@rm -rf $(BUILD) && mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/obj $(SOURCES) \
	  > $(BUILD)/build.log 2>&1 || { cat $(BUILD)/build.log; exit 1; }
	@for seed in $(SEEDS); do \
	  $(BUILD)/obj/sim +seed=$$seed > $(BUILD)/seed$$seed.log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL|ERROR|RATE)|passed, |%Error' $(BUILD)/seed$$seed.log | sed "s/^/seed $$seed: /"; \
	  test $$status -eq 0 || exit 1; \
	done

clean:
	rm -rf $(BUILD)
