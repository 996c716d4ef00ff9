# =============================================================================
# Makefile : Build and run the scratchpad unit testbench
# =============================================================================

ROOT  ?= $(dir $(lastword $(MAKEFILE_LIST)))../../..
SEED  ?= 1

# CFG=layout runs the 256 KiB scratchpad of the layout build
CFG   ?= default
ifeq ($(CFG),layout)
BUILD ?= $(ROOT)/build/unit/spm_layout
CFG_FLAGS := -DOPW_LAYOUT
else
BUILD ?= $(ROOT)/build/unit/spm
CFG_FLAGS :=
endif

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/opw_lib.f)) \
           $(ROOT)/rtl/spm/opw_spm_bank.sv \
           $(ROOT)/rtl/spm/opw_spm_request.sv \
           $(ROOT)/rtl/spm/opw_spm_return.sv \
           $(ROOT)/rtl/spm/opw_spm.sv \
           $(ROOT)/dv/unit/spm/tb_opw_spm.sv

# Faults are injected by hierarchical writes into the RAM model, and tasks
# drive the same ports from several processes, hence MULTIDRIVEN. Testbench
# arithmetic is done on int and narrowed into port fields, hence the width waivers.
# Remaining testbench warnings are printed but not fatal.
VFLAGS := --binary --timing --assert -j 2 --output-groups 0 -Wno-fatal -Wno-MULTIDRIVEN -Wno-WIDTHTRUNC \
          -Wno-WIDTHEXPAND --x-assign unique --x-initial unique --top-module tb_opw_spm $(CFG_FLAGS)

.PHONY: test build clean

test: build
	$(BUILD)/Vtb_opw_spm +verilator+seed+$(SEED) +verilator+rand+reset+2

build: $(BUILD)/Vtb_opw_spm

$(BUILD)/Vtb_opw_spm: $(SOURCES)
	@mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD) -o Vtb_opw_spm $(SOURCES)

clean:
	rm -rf $(BUILD)
