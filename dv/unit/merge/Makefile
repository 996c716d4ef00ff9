# =============================================================================
# Makefile : opw_merge unit testbench
# =============================================================================

ROOT  ?= ../../..
BUILD ?= $(ROOT)/build/merge/tb
SEED  ?= 1

SOURCES := \
	$(ROOT)/rtl/pkg/opw_pkg.sv \
	$(ROOT)/rtl/lib/opw_fifo.sv \
	$(ROOT)/rtl/lib/opw_rst_pipe.sv \
	$(ROOT)/rtl/lib/opw_rr_arb.sv \
	$(ROOT)/rtl/lib/opw_ram_1r1w.sv \
	$(ROOT)/rtl/merge/opw_merge_pkg.sv \
	$(ROOT)/rtl/merge/opw_merge_fetch_group.sv \
	$(ROOT)/rtl/merge/opw_merge_fetch_issue.sv \
	$(ROOT)/rtl/merge/opw_merge_fetch.sv \
	$(ROOT)/rtl/merge/opw_merge_refill_next.sv \
	$(ROOT)/rtl/merge/opw_merge_refill_issue.sv \
	$(ROOT)/rtl/merge/opw_merge_refill_lists.sv \
	$(ROOT)/rtl/merge/opw_merge_refill_land.sv \
	$(ROOT)/rtl/merge/opw_merge_refill.sv \
	$(ROOT)/rtl/merge/opw_merge_node.sv \
	$(ROOT)/rtl/merge/opw_merge_wide.sv \
	$(ROOT)/rtl/merge/opw_merge_subtree.sv \
	$(ROOT)/rtl/merge/opw_merge_tree.sv \
	$(ROOT)/rtl/merge/opw_merge_lcode.sv \
	$(ROOT)/rtl/merge/opw_merge_join.sv \
	$(ROOT)/rtl/merge/opw_merge_tie.sv \
	$(ROOT)/rtl/merge/opw_merge_root.sv \
	$(ROOT)/rtl/merge/opw_merge_store.sv \
	$(ROOT)/rtl/merge/opw_merge_pack.sv \
	$(ROOT)/rtl/merge/opw_merge_out.sv \
	$(ROOT)/rtl/merge/opw_merge_leafpos.sv \
	$(ROOT)/rtl/merge/opw_merge.sv \
	tb_merge.sv

.PHONY: test quick build

test: build
	$(BUILD)/Vtb_merge +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Short set for mutant runs, on the build of the full set
quick: build
	$(BUILD)/Vtb_merge +quick +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

build: $(BUILD)/Vtb_merge

$(BUILD)/Vtb_merge: $(SOURCES) Makefile
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -j 2 --output-groups 0 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 \
		--top-module tb_merge -Mdir $(BUILD) -o Vtb_merge $(SOURCES)
