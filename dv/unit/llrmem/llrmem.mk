LLRMEM_BUILD := $(BUILD)/llrmem
LLRMEM_TB := $(LLRMEM_BUILD)/tb/Vtb_stn_llrmem
LLRMEM_SEED := 11
LLRMEM_SOURCES := $(RTL_PKG) $(shell cat rtl/prim/prim.f rtl/qpp/qpp.f rtl/llrmem/llrmem.f)

TESTS += test-llrmem

.PHONY: test-llrmem

$(LLRMEM_TB): $(LLRMEM_SOURCES) rtl/llrmem/llrmem.f dv/unit/llrmem/tb_stn_llrmem.sv dv/unit/llrmem/llrmem.mk \
  $(wildcard dv/model/*.sv dv/model/*.svh)
	mkdir -p $(LLRMEM_BUILD)/tb
	$(VERILATOR) $(VFLAGS_COMMON) $(COV_VFLAGS) --binary -j 2 -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	  --top-module tb_stn_llrmem -Mdir $(LLRMEM_BUILD)/tb \
	  $(RTL_PKG) -f rtl/prim/prim.f -f rtl/qpp/qpp.f -f rtl/llrmem/llrmem.f \
	  +incdir+dv/model dv/model/stn_model_pkg.sv dv/unit/llrmem/tb_stn_llrmem.sv

# The overflow run passes only if the assertion fires and o_hold_overflow pulses once
test-llrmem: $(LLRMEM_TB)
	$(LLRMEM_TB) +verilator+rand+reset+2 +verilator+seed+$(LLRMEM_SEED) +seed=$(LLRMEM_SEED) \
	  +verilator+coverage+file+$(LLRMEM_BUILD)/tb_stn_llrmem.cov.dat > $(LLRMEM_BUILD)/tb_stn_llrmem.log 2>&1; status=$$?; cat $(LLRMEM_BUILD)/tb_stn_llrmem.log; \
	  test $$status -eq 0 && grep -q "^tb_stn_llrmem: [1-9][0-9]* passed, 0 failed" \
	  $(LLRMEM_BUILD)/tb_stn_llrmem.log
	$(LLRMEM_TB) +verilator+rand+reset+2 +verilator+seed+$(LLRMEM_SEED) +seed=$(LLRMEM_SEED) \
	  +overflow +verilator+error+limit+100 +verilator+coverage+file+$(LLRMEM_BUILD)/overflow.cov.dat \
	  > $(LLRMEM_BUILD)/overflow.log 2>&1; \
	  status=$$?; cat $(LLRMEM_BUILD)/overflow.log; test $$status -eq 0 && \
	  grep -q "Assertion failed in tb_stn_llrmem.u_dut.a_no_hold_overflow" \
	  $(LLRMEM_BUILD)/overflow.log && \
	  grep -q "^overflow test: [1-9][0-9]* passed, 0 failed" $(LLRMEM_BUILD)/overflow.log && \
	  echo "overflow test: assertion fired as expected"
