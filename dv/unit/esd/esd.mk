ESD_DIR := dv/unit/esd
ESD_BUILD := $(BUILD)/esd_tb
ESD_SIM := $(ESD_BUILD)/Vtb_stn_esd
ESD_SEEDS := 1 2 3
ESD_RTL := $(RTL_PKG) $(shell cat rtl/prim/prim.f rtl/esd/esd.f)
ESD_PROPS := $(ESD_DIR)/stn_esd_props.sv $(ESD_DIR)/stn_esd_bind.sv
ESD_TB := dv/model/stn_model_pkg.sv $(ESD_DIR)/stn_esd_tb_pkg.sv $(ESD_DIR)/tb_stn_esd.sv
ESD_RUN := +verilator+rand+reset+2

TESTS += test-esd

.PHONY: test-esd

$(ESD_SIM): $(ESD_RTL) $(ESD_PROPS) $(ESD_TB) rtl/prim/prim.f rtl/esd/esd.f $(ESD_DIR)/esd.mk \
  $(wildcard dv/model/*.svh)
	@mkdir -p $(ESD_BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) $(COV_VFLAGS) --binary -j 2 --timescale 1ns/1ps -Wno-WIDTH -Wno-UNUSED \
	  --top-module tb_stn_esd -Mdir $(ESD_BUILD)/obj -o ../Vtb_stn_esd +incdir+dv/model \
	  $(ESD_RTL) $(ESD_PROPS) $(ESD_TB) > $(ESD_BUILD)/build.log 2>&1 \
	  || { tail -30 $(ESD_BUILD)/build.log; exit 1; }

# Every seed must finish with every job passed, every required cover point hit
# and no assertion error
test-esd: $(ESD_SIM)
	@result=0; for seed in $(ESD_SEEDS); do \
	  $(ESD_SIM) $(ESD_RUN) +verilator+seed+$$seed +seed=$$seed \
	    +verilator+coverage+file+$(ESD_BUILD)/run_$$seed.cov.dat > $(ESD_BUILD)/run_$$seed.log 2>&1; \
	  status=$$?; echo "seed $$seed"; \
	  grep "^CASE\|%Error\|passed, .* failed$$" $(ESD_BUILD)/run_$$seed.log | head -20; \
	  test $$status -eq 0 && ! grep -q "%Error" $(ESD_BUILD)/run_$$seed.log && \
	    grep -q "^[1-9][0-9]* passed, 0 failed$$" $(ESD_BUILD)/run_$$seed.log || result=1; \
	done; exit $$result

# Formal proof of the decided-state properties on one unit at W = 10, outside
# the test target. The sources are staged in one folder with the behavioural
# RAM of the harness in place of the wrapper. Every task must end in PASS, so
# a counterexample, an unknown or a time-out fails the target.
ESD_FORMAL := $(BUILD)/esd_formal
ESD_FORMAL_SOURCES := $(RTL_PKG) rtl/esd/stn_esd.sv $(ESD_DIR)/stn_esd_props.sv \
  dv/formal/esd/stn_ram_1p_formal.sv dv/formal/esd/stn_esd_formal.sv dv/formal/esd/esd.sby
ESD_FORMAL_TASKS := prove_w10 prove_w20 cover
ESD_FORMAL_TIMEOUT := 1200

.PHONY: formal-esd

formal-esd:
	@rm -rf $(ESD_FORMAL) && mkdir -p $(ESD_FORMAL)
	cp $(ESD_FORMAL_SOURCES) $(ESD_FORMAL)/
	cd $(ESD_FORMAL) && timeout $(ESD_FORMAL_TIMEOUT) sby -j 2 -f esd.sby $(ESD_FORMAL_TASKS) > sby.log 2>&1; \
	  status=$$?; \
	  grep "DONE\|summary: \(engine\|Elapsed clock\|successful\)\|reached cover" sby.log; \
	  for task in $(ESD_FORMAL_TASKS); do \
	    grep -q "^PASS" esd_$$task/status 2>/dev/null || { echo "formal-esd: $$task did not pass"; exit 1; }; \
	  done; \
	  exit $$status
