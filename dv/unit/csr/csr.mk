PYTHON ?= python3

CSR_DIR := dv/unit/csr
CSR_BUILD := $(BUILD)/csr
CSR_RTL := $(shell cat rtl/csr/csr.f)
CSR_PRIM_RTL := $(shell cat rtl/prim/prim.f)
CSR_TB := $(CSR_DIR)/csr_if.sv $(CSR_DIR)/csr_tb_pkg.sv $(CSR_DIR)/csr_test_pkg.sv \
  $(CSR_DIR)/tb_stn_csr.sv
CSR_SEEDS := 1 2 3
CSR_RUN := +verilator+rand+reset+2
CSR_VFLAGS := --binary $(VFLAGS_COMMON) --timescale 1ns/1ps -j 2

.PHONY: test-csr check-csr-header
TESTS += test-csr

$(CSR_BUILD)/sim/Vtb: $(RTL_PKG) $(CSR_PRIM_RTL) rtl/prim/prim.f $(CSR_RTL) rtl/csr/csr.f $(CSR_TB)
	@mkdir -p $(CSR_BUILD)
	$(VERILATOR) $(CSR_VFLAGS) $(COV_VFLAGS) -Mdir $(CSR_BUILD)/sim -o Vtb $(RTL_PKG) -f rtl/prim/prim.f \
	  -f rtl/csr/csr.f $(CSR_TB) --top-module tb_stn_csr > $(CSR_BUILD)/build.log 2>&1 \
	  || { tail -30 $(CSR_BUILD)/build.log; exit 1; }

# $(1) seed
define csr_run
	$(CSR_BUILD)/sim/Vtb $(CSR_RUN) +verilator+seed+$(1) +verilator+coverage+file+$(CSR_BUILD)/run_$(1).cov.dat \
	  > $(CSR_BUILD)/run_$(1).log 2>&1 \
	  || { tail -20 $(CSR_BUILD)/run_$(1).log; exit 1; }
	@grep "tb_stn_csr: " $(CSR_BUILD)/run_$(1).log

endef

# The header must match the package offsets and the register tables of the interface note
check-csr-header:
	$(PYTHON) $(CSR_DIR)/check_header.py --pkg $(RTL_PKG) --doc doc/interface.rst \
	  --header sw/stn_regs.h --cc $(CC)

# A job reported twice must stop the simulation on the exactly-once assertion
test-csr: $(CSR_BUILD)/sim/Vtb check-csr-header
	$(foreach seed,$(CSR_SEEDS),$(call csr_run,$(seed)))
	@if $(CSR_BUILD)/sim/Vtb $(CSR_RUN) +verilator+seed+1 +double_report \
	    > $(CSR_BUILD)/negative_report_once.log 2>&1; then \
	  echo "negative double_report: 0 passed, 1 failed (simulation ended without the assertion)"; \
	  exit 1; \
	elif grep -q "Assertion failed in .*u_dut\.a_report_once" $(CSR_BUILD)/negative_report_once.log; then \
	  echo "negative double_report: 1 passed, 0 failed"; \
	else \
	  tail -5 $(CSR_BUILD)/negative_report_once.log; \
	  echo "negative double_report: 0 passed, 1 failed"; exit 1; \
	fi
