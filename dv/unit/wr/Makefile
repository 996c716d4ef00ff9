# =============================================================================
# Makefile : Build and run the opw_wr unit testbench
# =============================================================================

ROOT  ?= ../../..
BUILD ?= $(ROOT)/build/unit_wr

RTL := $(ROOT)/rtl/pkg/opw_pkg.sv \
       $(ROOT)/rtl/lib/opw_fifo.sv \
       $(ROOT)/rtl/lib/opw_rst_pipe.sv \
       $(ROOT)/rtl/lib/opw_ram_1r1w.sv \
       $(ROOT)/rtl/lib/opw_err_pick.sv \
       $(ROOT)/rtl/wr/opw_wr_stream.sv \
       $(ROOT)/rtl/wr/opw_wr_ctrl.sv \
       $(ROOT)/rtl/wr/opw_wr_chain.sv \
       $(ROOT)/rtl/wr/opw_wr_burst.sv \
       $(ROOT)/rtl/wr/opw_wr_port_w.sv \
       $(ROOT)/rtl/wr/opw_wr_port_err.sv \
       $(ROOT)/rtl/wr/opw_wr_port.sv \
       $(ROOT)/rtl/wr/opw_wr.sv

# The testbench drives each client from its own process, so the packed
# request arrays are written from several blocks
VFLAGS := --binary --timing --assert -j 2 --output-groups 0 -Wno-fatal -Wno-lint -Wno-style \
          -Wno-MULTIDRIVEN --x-assign unique --x-initial unique --timescale 1ns/1ps

run: $(BUILD)/Vtb_opw_wr
	$(BUILD)/Vtb_opw_wr +verilator+rand+reset+2 +verilator+seed+7

$(BUILD)/Vtb_opw_wr: $(RTL) tb_opw_wr.sv
	@mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD) --top-module tb_opw_wr $(RTL) tb_opw_wr.sv

.PHONY: run
