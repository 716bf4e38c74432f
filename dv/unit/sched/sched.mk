SCHED_DIR := dv/unit/sched
SCHED_BUILD := $(BUILD)/sched
SCHED_RTL := $(wildcard rtl/*/*.sv rtl/*/*.f)
SCHED_SEEDS := 1 2
SCHED_RUN := +verilator+rand+reset+2

.PHONY: test-sched

TESTS += test-sched

$(SCHED_BUILD)/Vtb: $(SCHED_RTL) rtl/top/stn_top.f $(SCHED_DIR)/tb_stn_sched.sv
	@mkdir -p $(SCHED_BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) $(COV_VFLAGS) --binary -j 4 --timescale 1ns/1ps -Wno-WIDTH -Wno-UNUSED \
	  -Mdir $(SCHED_BUILD)/obj -o ../Vtb -f rtl/top/stn_top.f $(SCHED_DIR)/tb_stn_sched.sv \
	  --top-module tb_stn_sched > $(SCHED_BUILD)/build.log 2>&1 \
	  || { tail -30 $(SCHED_BUILD)/build.log; exit 1; }

# Every seed must end with no failed check
test-sched: $(SCHED_BUILD)/Vtb
	@for seed in $(SCHED_SEEDS); do \
	  $(SCHED_BUILD)/Vtb $(SCHED_RUN) +verilator+seed+$$seed +verilator+coverage+file+$(SCHED_BUILD)/run_$$seed.cov.dat \
	    > $(SCHED_BUILD)/run_$$seed.log 2>&1 \
	    || { tail -30 $(SCHED_BUILD)/run_$$seed.log; exit 1; }; \
	  echo "seed $$seed"; \
	  grep "^CYCLES\|^HALF_ITERATION\|^LOAD\|^CASES\|^COVER\|passed, .* failed$$" $(SCHED_BUILD)/run_$$seed.log; \
	  grep -q "^[0-9]* passed, 0 failed$$" $(SCHED_BUILD)/run_$$seed.log || exit 1; \
	done
