QPP_BUILD := $(BUILD)/qpp
QPP_SOURCES := $(RTL_PKG) $(shell cat rtl/qpp/qpp.f)
QPP_TB := $(QPP_BUILD)/tb/Vtb_stn_qpp
QPP_SEED := 7

TESTS += test-qpp

.PHONY: test-qpp formal-qpp

$(QPP_TB): $(QPP_SOURCES) rtl/qpp/qpp.f dv/unit/qpp/tb_stn_qpp.sv dv/unit/qpp/qpp.mk \
  $(wildcard dv/model/*.sv dv/model/*.svh)
	mkdir -p $(QPP_BUILD)/tb
	$(VERILATOR) $(VFLAGS_COMMON) $(COV_VFLAGS) --binary -j 2 -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	  --top-module tb_stn_qpp -Mdir $(QPP_BUILD)/tb \
	  $(RTL_PKG) -f rtl/qpp/qpp.f +incdir+dv/model dv/model/stn_model_pkg.sv dv/unit/qpp/tb_stn_qpp.sv

test-qpp: $(QPP_TB)
	$(QPP_TB) +verilator+rand+reset+2 +verilator+seed+$(QPP_SEED) +seed=$(QPP_SEED) \
	  +verilator+coverage+file+$(QPP_BUILD)/tb_stn_qpp.cov.dat \
	  > $(QPP_BUILD)/tb_stn_qpp.log 2>&1; status=$$?; cat $(QPP_BUILD)/tb_stn_qpp.log; \
	  test $$status -eq 0 && grep -q "^tb_stn_qpp: [1-9][0-9]* passed, 0 failed" $(QPP_BUILD)/tb_stn_qpp.log

# Bounded proofs of the lane sequences at the smallest K of the LTE table, outside the test
# target. Every task must end in PASS, so a counterexample, an error or a time-out fails it.
QPP_FORMAL := $(QPP_BUILD)/formal
QPP_FORMAL_TASKS := k40 k48 k56 k64 k40_any k48_any k56_any k64_any
QPP_FORMAL_JOBS ?= 4

formal-qpp:
	@rm -rf $(QPP_FORMAL) && mkdir -p $(QPP_FORMAL)
	sby -f -j $(QPP_FORMAL_JOBS) --prefix $(QPP_FORMAL)/qpp dv/formal/qpp/qpp.sby $(QPP_FORMAL_TASKS) \
	  > $(QPP_FORMAL)/sby.log 2>&1; status=$$?; \
	  grep "summary: Elapsed clock\|DONE" $(QPP_FORMAL)/sby.log; \
	  for task in $(QPP_FORMAL_TASKS); do \
	    grep -q "^PASS" $(QPP_FORMAL)/qpp_$$task/status 2>/dev/null || \
	      { echo "formal-qpp: $$task did not pass"; exit 1; }; \
	  done; exit $$status
