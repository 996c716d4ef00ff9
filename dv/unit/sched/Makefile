# =============================================================================
# Makefile : Scheduler unit testbench
# =============================================================================

ROOT      := $(abspath ../../..)
BUILD     := $(ROOT)/build/unit/sched
VERILATOR ?= verilator
SEEDS     ?= 1 2 3

# File lists are relative to the repository root, where Verilator runs
SOURCES := rtl/lint_waivers.vlt -f rtl/opw_lib.f \
           rtl/sched/opw_sched_pkg.sv rtl/sched/opw_sched_fetch.sv rtl/sched/opw_sched_plan.sv \
           rtl/sched/opw_sched_leaves.sv rtl/sched/opw_sched_positions.sv rtl/sched/opw_sched_res.sv rtl/sched/opw_sched_cmd.sv \
           rtl/sched/opw_sched_table.sv rtl/sched/opw_sched_rdmux.sv rtl/sched/opw_sched_join.sv \
           rtl/sched/opw_sched_seq.sv rtl/sched/opw_sched_ctx.sv rtl/sched/opw_sched_stage.sv \
           rtl/sched/opw_sched.sv dv/unit/sched/tb_sched.sv
PLAN_SOURCES := rtl/lint_waivers.vlt -f rtl/opw_lib.f rtl/sched/opw_sched_pkg.sv \
                rtl/sched/opw_sched_plan.sv dv/unit/sched/tb_sched_plan.sv
VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 --output-groups 0 \
           +incdir+dv/unit/sched -o sim

.PHONY: run clean

run:
	@rm -rf $(BUILD) && mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --top-module tb_sched --Mdir $(BUILD)/obj $(SOURCES) \
	  > $(BUILD)/build.log 2>&1 || { cat $(BUILD)/build.log; exit 1; }
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --top-module tb_sched_plan --Mdir $(BUILD)/plan \
	  $(PLAN_SOURCES) > $(BUILD)/plan_build.log 2>&1 || { cat $(BUILD)/plan_build.log; exit 1; }
	$(BUILD)/plan/sim > $(BUILD)/plan.log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL|ERROR)|passed, ' $(BUILD)/plan.log; test $$status -eq 0
	@for seed in $(SEEDS); do \
	  $(BUILD)/obj/sim +seed=$$seed > $(BUILD)/seed$$seed.log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL|ERROR)|passed, ' $(BUILD)/seed$$seed.log | sed "s/^/seed $$seed: /"; \
	  test $$status -eq 0 || exit 1; \
	done

clean:
	rm -rf $(BUILD)
