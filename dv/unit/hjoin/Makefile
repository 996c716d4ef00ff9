# =============================================================================
# Makefile : opw_hjoin unit testbench
# =============================================================================

ROOT  ?= ../../..
BUILD ?= $(ROOT)/build/hjoin/tb
SEED  ?= 1

SOURCES := \
	$(ROOT)/rtl/pkg/opw_pkg.sv \
	$(ROOT)/rtl/lib/opw_fifo.sv \
	$(ROOT)/rtl/lib/opw_rst_pipe.sv \
	$(ROOT)/rtl/lib/opw_ram_1r1w.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_pkg.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_unpack.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_hash.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_build_read.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_build_slot.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_build_write.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_build.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_bloom.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_walk.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_mark.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_unmatched.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_rdport.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_verify.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_store.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_rowfetch.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_probe_ports.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_probe_read.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_probe_issue.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_probe_compare.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_probe_confirm.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_probe_pick.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_probe_beat.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_probe_chain.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_probe_emit.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin_probe.sv \
	$(ROOT)/rtl/hjoin/opw_hjoin.sv \
	tb_hjoin.sv

.PHONY: test build

test: build
	$(BUILD)/Vtb_hjoin +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

build: $(BUILD)/Vtb_hjoin

$(BUILD)/Vtb_hjoin: $(SOURCES) Makefile
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -j 2 --output-groups 0 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 \
		--top-module tb_hjoin -Mdir $(BUILD) -o Vtb_hjoin $(SOURCES)
