STOP_DIR := dv/unit/stop
STOP_BUILD := $(BUILD)/stop
STOP_SIM := $(STOP_BUILD)/Vtb_stn_stop
STOP_SEEDS := 1 2 3
STOP_RTL := $(RTL_PKG) $(shell cat rtl/prim/prim.f rtl/stop/stop.f)
STOP_TB := $(STOP_DIR)/stn_stop_if.sv $(STOP_DIR)/stn_stop_tb_pkg.sv $(STOP_DIR)/tb_stn_stop.sv
STOP_RUN := +verilator+rand+reset+2

TESTS += test-stop

.PHONY: test-stop

$(STOP_SIM): $(STOP_RTL) $(STOP_TB) rtl/prim/prim.f rtl/stop/stop.f $(STOP_DIR)/stop.mk
	@mkdir -p $(STOP_BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) $(COV_VFLAGS) --binary -j 2 --timescale 1ns/1ps -Wno-WIDTH -Wno-UNUSED --top-module tb_stn_stop \
	  -Mdir $(STOP_BUILD)/obj -o ../Vtb_stn_stop $(STOP_RTL) $(STOP_TB) > $(STOP_BUILD)/build.log 2>&1 \
	  || { tail -30 $(STOP_BUILD)/build.log; exit 1; }

# Every seed must end with no failed check and no assertion error. The error limit is raised so that
# one assertion does not hide the checks after it. The write into an owned buffer must trip the unit's
# own assertion.
test-stop: $(STOP_SIM)
	@result=0; for seed in $(STOP_SEEDS); do \
	  $(STOP_SIM) $(STOP_RUN) +verilator+seed+$$seed +seed=$$seed +verilator+error+limit+1000 \
	    +verilator+coverage+file+$(STOP_BUILD)/run_$$seed.cov.dat \
	    > $(STOP_BUILD)/run_$$seed.log 2>&1; status=$$?; echo "seed $$seed"; \
	  grep "^\[\|Error\|sweep time\|passed, .* failed$$" $(STOP_BUILD)/run_$$seed.log | grep -v " done, "; \
	  test $$status -eq 0 && ! grep -q "%Error" $(STOP_BUILD)/run_$$seed.log && \
	    grep -q "^[0-9]* passed, 0 failed$$" $(STOP_BUILD)/run_$$seed.log || result=1; \
	done; \
	$(STOP_SIM) $(STOP_RUN) +verilator+seed+2 +seed=2 +illegal_write +verilator+error+limit+100 \
	  +verilator+coverage+file+$(STOP_BUILD)/illegal_write.cov.dat \
	  > $(STOP_BUILD)/illegal_write.log 2>&1; status=$$?; \
	grep "FAIL\|Assertion\|passed, .* failed$$" $(STOP_BUILD)/illegal_write.log; \
	test $$status -eq 0 && grep -q "^illegal write: [0-9]* passed, 0 failed$$" $(STOP_BUILD)/illegal_write.log && \
	  grep -q "Assertion failed in tb_stn_stop.u_dut.a_" $(STOP_BUILD)/illegal_write.log && \
	  echo "illegal write: the owned-buffer assertion fired" || result=1; \
	exit $$result
