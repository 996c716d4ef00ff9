# =============================================================================
# Makefile : opw_part unit testbench
# =============================================================================

ROOT  ?= ../../..
BUILD ?= $(ROOT)/build/part/tb
SEED  ?= 1

SOURCES := \
	$(ROOT)/rtl/pkg/opw_pkg.sv \
	$(ROOT)/rtl/lib/opw_fifo.sv \
	$(ROOT)/rtl/lib/opw_rst_pipe.sv \
	$(ROOT)/rtl/lib/opw_ram_1r1w.sv \
	$(ROOT)/rtl/part/opw_part_pkg.sv \
	$(ROOT)/rtl/part/opw_part_align.sv \
	$(ROOT)/rtl/part/opw_part_hash.sv \
	$(ROOT)/rtl/part/opw_part_hist.sv \
	$(ROOT)/rtl/part/opw_part_dispatch.sv \
	$(ROOT)/rtl/part/opw_part_bank.sv \
	$(ROOT)/rtl/part/opw_part_port.sv \
	$(ROOT)/rtl/part/opw_part_scatter.sv \
	$(ROOT)/rtl/part/opw_part_out.sv \
	$(ROOT)/rtl/part/opw_part_ctrl.sv \
	$(ROOT)/rtl/part/opw_part.sv \
	tb_part.sv

.PHONY: test build

test: build
	$(BUILD)/Vtb_part +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

build: $(BUILD)/Vtb_part

$(BUILD)/Vtb_part: $(SOURCES) Makefile
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -j 2 --output-groups 0 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 \
		--top-module tb_part -Mdir $(BUILD) -o Vtb_part $(SOURCES)
