# =============================================================================
# Makefile : opw_filt unit testbench
# =============================================================================

ROOT  ?= ../../..
BUILD ?= $(ROOT)/build/filt/tb
SEED  ?= 1

SOURCES := \
	$(ROOT)/rtl/pkg/opw_pkg.sv \
	$(ROOT)/rtl/lib/opw_fifo.sv \
	$(ROOT)/rtl/lib/opw_rst_pipe.sv \
	$(ROOT)/rtl/lib/opw_ram_1r1w.sv \
	$(ROOT)/rtl/norm/opw_norm_pkg.sv \
	$(ROOT)/rtl/norm/opw_norm_tile.sv \
	$(ROOT)/rtl/norm/opw_norm_col.sv \
	$(ROOT)/rtl/norm/opw_norm_key.sv \
	$(ROOT)/rtl/norm/opw_norm_pack.sv \
	$(ROOT)/rtl/norm/opw_norm.sv \
	$(ROOT)/rtl/filt/opw_filt_pkg.sv \
	$(ROOT)/rtl/filt/opw_filt_load.sv \
	$(ROOT)/rtl/filt/opw_filt_beats.sv \
	$(ROOT)/rtl/filt/opw_filt_eval.sv \
	$(ROOT)/rtl/filt/opw_filt_pack.sv \
	$(ROOT)/rtl/filt/opw_filt_front.sv \
	$(ROOT)/rtl/filt/opw_filt_route.sv \
	$(ROOT)/rtl/filt/opw_filt.sv \
	tb_filt.sv

.PHONY: test build

test: build
	$(BUILD)/Vtb_filt +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

build: $(BUILD)/Vtb_filt

$(BUILD)/Vtb_filt: $(SOURCES) Makefile
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -j 2 --output-groups 0 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 \
		--top-module tb_filt -Mdir $(BUILD) -o Vtb_filt $(SOURCES)
