# =============================================================================
# Makefile : Build and run the run generator unit testbench
# =============================================================================

ROOT  ?= $(dir $(lastword $(MAKEFILE_LIST)))../../..
BUILD ?= $(ROOT)/build/unit/bsort
SEED  ?= 1

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/opw_lib.f)) \
           $(ROOT)/rtl/bsort/opw_bsort_pkg.sv \
           $(ROOT)/rtl/bsort/opw_bsort_stage.sv \
           $(ROOT)/rtl/bsort/opw_bsort_ranks.sv \
           $(ROOT)/rtl/bsort/opw_bsort_net_lo.sv \
           $(ROOT)/rtl/bsort/opw_bsort_net_hi.sv \
           $(ROOT)/rtl/bsort/opw_bsort_in.sv \
           $(ROOT)/rtl/bsort/opw_bsort_issue.sv \
           $(ROOT)/rtl/bsort/opw_bsort_refine.sv \
           $(ROOT)/rtl/bsort/opw_bsort_held.sv \
           $(ROOT)/rtl/bsort/opw_bsort_out.sv \
           $(ROOT)/rtl/bsort/opw_bsort.sv \
           $(ROOT)/dv/unit/bsort/tb_opw_bsort.sv

# Tasks drive the same ports from several processes, hence MULTIDRIVEN.
# Testbench arithmetic is done on int and narrowed into port fields, hence
# the width waivers. Remaining testbench warnings are printed but not fatal.
VFLAGS := --binary --timing --assert -j 2 --output-groups 0 -Wno-fatal -Wno-MULTIDRIVEN -Wno-WIDTHTRUNC \
          -Wno-WIDTHEXPAND --x-assign unique --x-initial unique --top-module tb_opw_bsort

.PHONY: test build clean

test: build
	$(BUILD)/Vtb_opw_bsort +verilator+seed+$(SEED) +verilator+rand+reset+2

build: $(BUILD)/Vtb_opw_bsort

$(BUILD)/Vtb_opw_bsort: $(SOURCES)
	@mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD) -o Vtb_opw_bsort $(SOURCES)

clean:
	rm -rf $(BUILD)
