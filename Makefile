VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
BUILD ?= build

VFLAGS_COMMON := --timing --assert -Wno-fatal -O2
RTL_PKG := rtl/pkg/stn_pkg.sv
PRIM_F := rtl/prim/prim.f
TOP_F := rtl/top/stn_top.f
WAIVERS := syn/lint_waivers.vlt

TESTS :=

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
all: lint test elab

help:
	@echo "lint   Verilator -Wall and slang on every shipped file list"
	@echo "test   unit and top-level tests ($(TESTS))"
	@echo "elab   Yosys read_slang of the whole design with structural checks"
	@echo "outside CI: latency accuracy energy esd-study iter-study fer-model formal-qpp synth timing timing-siso pnr-siso pnr"

# LINT
# unit:top pairs; every unit list is linted with the package and the wrappers
LINT_UNITS := prim:stn_fifo csr:stn_csr dma:stn_dma ratedm:stn_ratedm qpp:stn_qpp qpp:stn_qpp_check enc:stn_enc \
	llrmem:stn_llrmem esd:stn_esd siso:stn_siso stop:stn_stop sched:stn_sched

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
	@echo "lint passed"

# TEST
test: $(TESTS)
	@echo "all test targets passed: $(TESTS)"

# ELAB
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	@echo "elab passed"
