VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= python3
BUILD ?= build

VFLAGS_COMMON := --timing --assert -Wno-fatal -O2
RTL_PKG := rtl/pkg/stn_pkg.sv
PRIM_F := rtl/prim/prim.f
TOP_F := rtl/top/stn_top.f
WAIVERS := syn/lint_waivers.vlt

TESTS :=

# Verilator's C++ objects are cached in the build folder, so a mutant run recompiles only the
# objects that its mutation changed
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1

include $(wildcard dv/unit/*/*.mk)
include $(wildcard dv/model/*.mk)
include $(wildcard dv/tb/tb.mk)
include $(wildcard dv/float/accuracy.mk)
include $(wildcard dv/energy/energy.mk)
include $(wildcard dv/mutants/mutants.mk)
include $(wildcard syn/syn.mk)
include $(wildcard dv/coverage/*.mk)
include $(wildcard dv/formal/*.mk)
include $(wildcard dv/gls/*.mk)

.PHONY: all lint test elab help
# The CI targets, in the order of the test command in the README
all: lint test elab coverage formal mutants

help:
	@echo "lint      Verilator -Wall and slang on every shipped file list, Verible format of every RTL file"
	@echo "test      unit and top-level tests ($(TESTS))"
	@echo "elab      Yosys read_slang of the whole design with structural checks, and the port budgets (budgets)"
	@echo "coverage  line and branch coverage of the RTL and the test plan's cover points"
	@echo "formal    SymbiYosys proofs at small sizes"
	@echo "mutants   every row of the mutant table against its test (dv/mutants/mutants.tsv)"
	@echo "outside CI: latency latency-enc accuracy energy esd-study esd-loss iter-study fer-model formal-dma-streams synth timing timing-siso budget-table pnr-ports pnr pnr-signoff (UNIT=<unit>) gls"

# LINT
# unit:top pairs; every unit list is linted with the package and the wrappers
LINT_UNITS := prim:stn_fifo csr:stn_csr dma:stn_dma ratedm:stn_ratedm qpp:stn_qpp qpp:stn_qpp_check enc:stn_enc \
	llrmem:stn_llrmem esd:stn_esd siso:stn_siso stop:stn_stop sched:stn_sched
RTL_FILES := $(shell find rtl -name '*.sv' | sort)

# Verible's --verify also returns 0 on a file it cannot parse, so any message fails the check
lint:
	@set -e; \
	for pair in $(LINT_UNITS); do \
	  unit=$${pair%%:*}; top=$${pair##*:}; \
	  extra=; [ "$$unit" = prim ] || extra="-f $(PRIM_F)"; \
	  [ "$$unit" = sched ] && extra="$$extra -f rtl/qpp/qpp.f"; \
	  [ "$$unit" = enc ] && extra="$$extra -f rtl/qpp/qpp.f"; \
	  [ "$$unit" = siso ] && extra="$$extra -f rtl/esd/esd.f"; \
	  echo "lint $$unit ($$top)"; \
	  $(VERILATOR) --lint-only -Wall $(WAIVERS) $(RTL_PKG) $$extra -f rtl/$$unit/$$unit.f --top-module $$top; \
	  $(SLANG) -q $(RTL_PKG) $$extra -f rtl/$$unit/$$unit.f --top $$top; \
	done
	@echo "lint top (stn_top)"
	@$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(TOP_F) --top-module stn_top
	@$(SLANG) -q -f $(TOP_F) --top stn_top
	@echo "format of every RTL file"
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "lint: $(VERIBLE_FORMAT) not found"; exit 1; }
	@test -n "$(RTL_FILES)" || { echo "lint: no RTL file found"; exit 1; }
	@bad=0; for file in $(RTL_FILES); do \
	  message=$$($(VERIBLE_FORMAT) --verify $$file 2>&1 >/dev/null) && [ -z "$$message" ] \
	    || { echo "$${message:-$$file: out of format}"; bad=$$((bad + 1)); }; \
	done; [ $$bad -eq 0 ] || { echo "lint: $$bad RTL files fail the Verible format check"; exit 1; }
	@echo "lint passed"

# TEST
test: $(TESTS)
	@echo "all test targets passed: $(TESTS)"

# ELAB
elab: budgets
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	@echo "elab passed"
