# =============================================================================
# Makefile : Lint, elaboration and test entry points
# =============================================================================

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
BUILD     := build

# Every Verilator build goes through ccache where it is installed. The unit
# testbenches are built without output groups, so a mutant copy compiles only
# the generated files that its change touches.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE        ?= ccache
export CCACHE_DIR      ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR  ?= $(CURDIR)
export CCACHE_MAXSIZE  ?= 4G
endif

RTL_LIST  := rtl/opw.f
LIB_LIST  := rtl/opw_lib.f
WAIVERS   := rtl/lint_waivers.vlt
VLINT     := $(VERILATOR) --lint-only -Wall $(WAIVERS)

# One unit folder with the package and the library, packages first
UNIT      ?=
TOP       ?= opw_$(UNIT)
UNIT_SV    = $(filter-out $(shell cat $(LIB_LIST)), \
               $(sort $(wildcard rtl/$(UNIT)/*_pkg.sv)) \
               $(filter-out %_pkg.sv,$(sort $(wildcard rtl/$(UNIT)/*.sv))))

.PHONY: lint lint-default lint-layout lint-macros lint-unit elab test coverage model mutants formal synth \
        synth-unit sweep pnr pnr-report layout-table

# =============================================================================
# Lint
# =============================================================================

lint: lint-default lint-layout lint-macros

lint-default:
	$(VLINT) -f $(RTL_LIST) --top-module opw_top
	$(SLANG) -q -f $(RTL_LIST) --top opw_top

# Layout configuration: OPW_LAYOUT selects OpwLayoutCfg as the opw_top default
lint-layout:
	$(VLINT) -DOPW_LAYOUT -f $(RTL_LIST) --top-module opw_top
	$(SLANG) -q -DOPW_LAYOUT -f $(RTL_LIST) --top opw_top

# Synthesis build: RAM wrappers on the ASAP7 macros, checked with their models
lint-macros:
	$(VLINT) -DOPW_ASAP7_MACROS -f $(RTL_LIST) rtl/lib/macros/*.sv --top-module opw_top
	$(SLANG) -q -DOPW_ASAP7_MACROS -f $(RTL_LIST) rtl/lib/macros/*.sv --top opw_top

lint-unit:
	@test -n "$(UNIT)" || { echo "usage: make lint-unit UNIT=<rtl folder> [TOP=<module>]"; exit 1; }
	@test -n "$(wildcard rtl/$(UNIT)/*.sv)" || { echo "no sources in rtl/$(UNIT)"; exit 1; }
	$(VLINT) -f $(LIB_LIST) $(UNIT_SV) --top-module $(TOP)
	$(SLANG) -q -f $(LIB_LIST) $(UNIT_SV) --top $(TOP)

# =============================================================================
# Elaboration
# =============================================================================

# Fails on a latch left after proc, a combinational loop, or an undriven or
# multiply driven net. Loops are searched after flattening so that paths
# through several modules are seen. read_slang ties an undriven variable to X
# without a message, so slang checks for undriven ports and variables first.
ELAB_SCRIPT := read_slang -f $(RTL_LIST) --top opw_top;
ELAB_SCRIPT += hierarchy -check -top opw_top; proc;
ELAB_SCRIPT += select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr;
ELAB_SCRIPT += flatten; opt_clean; check -assert;
ELAB_SCRIPT += scc -select; select -assert-none %

elab:
	@mkdir -p $(BUILD)/elab
	$(SLANG) -q -Wnone -Wundriven-port -Wunassigned-variable -Werror -f $(RTL_LIST) --top opw_top
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -p '$(ELAB_SCRIPT)'

# =============================================================================
# Other flows
# =============================================================================

test:
	$(MAKE) -f dv/test.mk

# Functional coverage of the top-level tests, outside CI
coverage:
	$(MAKE) -f dv/cover.mk coverage

model:
	$(MAKE) -f model/model.mk

mutants:
	dv/mutants/run

formal:
	dv/formal/run

synth synth-unit sweep pnr pnr-report layout-table:
	$(MAKE) -f syn/syn.mk $@
