VERILATOR ?= verilator
BUILD ?= build
SLANG ?= slang
VFLAGS_COMMON ?= --timing --assert -Wno-fatal -O2
RTL_PKG ?= rtl/pkg/stn_pkg.sv

SISO_DIR := dv/unit/siso
SISO_BUILD := $(BUILD)/siso
SISO_RTL := $(RTL_PKG) $(shell cat rtl/prim/prim.f rtl/esd/esd.f rtl/siso/siso.f)
SISO_MODEL := dv/model/stn_model_pkg.sv
SISO_MODEL += dv/unit/esd/stn_esd_props.sv dv/unit/esd/stn_esd_bind.sv
SISO_SEEDS := 1 2
SISO_RUN := +verilator+rand+reset+2 +verilator+quiet

.PHONY: test-siso lint-siso

TESTS += test-siso

$(SISO_BUILD)/Vtb: $(SISO_RTL) rtl/siso/siso.f rtl/esd/esd.f $(wildcard dv/model/*) $(SISO_DIR)/tb_stn_siso.sv
	@mkdir -p $(SISO_BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) $(COV_VFLAGS) --binary -j 2 --timescale 1ns/1ps -Wno-WIDTH -Wno-UNUSED \
	  -Mdir $(SISO_BUILD)/obj -o ../Vtb +incdir+dv/model \
	  $(SISO_RTL) $(SISO_MODEL) $(SISO_DIR)/tb_stn_siso.sv --top-module tb_stn_siso \
	  > $(SISO_BUILD)/build.log 2>&1 || { tail -30 $(SISO_BUILD)/build.log; exit 1; }

# A negative run passes only if the named assertion stops the simulation
# $(1) plusarg value, $(2) assertion label
define siso_negative
	@if $(SISO_BUILD)/Vtb $(SISO_RUN) +verilator+seed+1 +violate=$(1) > $(SISO_BUILD)/negative_$(1).log 2>&1; then \
	  echo "negative $(1): 0 passed, 1 failed (no assertion)"; exit 1; \
	elif grep -q "Assertion failed in .*u_siso\.$(2)" $(SISO_BUILD)/negative_$(1).log; then \
	  echo "negative $(1): 1 passed, 0 failed"; \
	else \
	  tail -5 $(SISO_BUILD)/negative_$(1).log; echo "negative $(1): 0 passed, 1 failed"; exit 1; \
	fi

endef

# Each seed runs every case, and any failed check fails the target
test-siso: $(SISO_BUILD)/Vtb
	@for seed in $(SISO_SEEDS); do \
	  $(SISO_BUILD)/Vtb $(SISO_RUN) +verilator+seed+$$seed +seed=$$seed \
	    +verilator+coverage+file+$(SISO_BUILD)/run_$$seed.cov.dat > $(SISO_BUILD)/run_$$seed.log 2>&1 \
	    || { tail -30 $(SISO_BUILD)/run_$$seed.log; exit 1; }; \
	  grep "^CYCLES" $(SISO_BUILD)/run_$$seed.log | head -1; \
	  grep " passed, " $(SISO_BUILD)/run_$$seed.log; \
	  grep -q "^[0-9]* passed, 0 failed$$" $(SISO_BUILD)/run_$$seed.log || exit 1; \
	done
	$(call siso_negative,gap,a_in_consecutive)
	$(call siso_negative,extra,a_in_expected)

# Every engine position, Verilator -Wall and slang
lint-siso:
	@for params in "-GFIRST=1" "" "-GLAST=1"; do \
	  $(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM $$params $(SISO_RTL) --top-module stn_siso || exit 1; \
	done
	$(SLANG) --quiet $(SISO_RTL) --top stn_siso
