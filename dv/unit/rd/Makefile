# =============================================================================
# Makefile : Build and run the opw_rd unit testbench
# =============================================================================

ROOT  ?= ../../..
BUILD ?= $(ROOT)/build/unit_rd

RTL := $(ROOT)/rtl/pkg/opw_pkg.sv \
       $(ROOT)/rtl/lib/opw_fifo.sv \
       $(ROOT)/rtl/lib/opw_rst_pipe.sv \
       $(ROOT)/rtl/lib/opw_ram_1r1w.sv \
       $(ROOT)/rtl/lib/opw_err_pick.sv \
       $(ROOT)/rtl/rd/opw_rd_pkg.sv \
       $(ROOT)/rtl/rd/opw_rd_split.sv \
       $(ROOT)/rtl/rd/opw_rd_client.sv \
       $(ROOT)/rtl/rd/opw_rd_ar.sv \
       $(ROOT)/rtl/rd/opw_rd_track.sv \
       $(ROOT)/rtl/rd/opw_rd_deliver_bulk.sv \
       $(ROOT)/rtl/rd/opw_rd_chain.sv \
       $(ROOT)/rtl/rd/opw_rd_deliver.sv \
       $(ROOT)/rtl/rd/opw_rd_readout.sv \
       $(ROOT)/rtl/rd/opw_rd_stripe.sv \
       $(ROOT)/rtl/rd/opw_rd_stripe_issue.sv \
       $(ROOT)/rtl/rd/opw_rd_stripe_plan.sv \
       $(ROOT)/rtl/rd/opw_rd_extract.sv \
       $(ROOT)/rtl/rd/opw_rd_mul.sv \
       $(ROOT)/rtl/rd/opw_rd_gather.sv \
       $(ROOT)/rtl/rd/opw_rd_scan_issue.sv \
       $(ROOT)/rtl/rd/opw_rd_scan_seq.sv \
       $(ROOT)/rtl/rd/opw_rd_scan_walk.sv \
       $(ROOT)/rtl/rd/opw_rd_scan.sv \
       $(ROOT)/rtl/rd/opw_rd.sv

# The testbench drives each client from its own process, so the packed
# request arrays are written from several blocks
VFLAGS := --binary -Wno-MULTIDRIVEN --timing --assert -j 2 --output-groups 0 -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique --timescale 1ns/1ps

run: $(BUILD)/Vtb_opw_rd
	$(BUILD)/Vtb_opw_rd +verilator+rand+reset+2 +verilator+seed+7

$(BUILD)/Vtb_opw_rd: $(RTL) tb_opw_rd.sv
	@mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD) --top-module tb_opw_rd $(RTL) tb_opw_rd.sv

.PHONY: run
