QPP_BUILD := $(BUILD)/qpp
QPP_SOURCES := $(RTL_PKG) $(shell cat rtl/qpp/qpp.f)
QPP_TB := $(QPP_BUILD)/tb/Vtb_stn_qpp
QPP_SEED := 7

TESTS += test-qpp

.PHONY: test-qpp formal-qpp

$(QPP_TB): $(QPP_SOURCES) rtl/qpp/qpp.f dv/unit/qpp/tb_stn_qpp.sv dv/unit/qpp/qpp.mk \
  $(wildcard dv/model/*.sv dv/model/*.svh)
	mkdir -p $(QPP_BUILD)/tb
	$(VERILATOR) $(VFLAGS_COMMON) $(COV_VFLAGS) --binary -j 0 -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	  --top-module tb_stn_qpp -Mdir $(QPP_BUILD)/tb \
	  $(RTL_PKG) -f rtl/qpp/qpp.f +incdir+dv/model dv/model/stn_model_pkg.sv dv/unit/qpp/tb_stn_qpp.sv

test-qpp: $(QPP_TB)
	$(QPP_TB) +verilator+rand+reset+2 +verilator+seed+$(QPP_SEED) +seed=$(QPP_SEED) \
	  +verilator+coverage+file+$(QPP_BUILD)/tb_stn_qpp.cov.dat \
	  > $(QPP_BUILD)/tb_stn_qpp.log 2>&1; status=$$?; cat $(QPP_BUILD)/tb_stn_qpp.log; \
	  test $$status -eq 0 && grep -q "^tb_stn_qpp: [1-9][0-9]* passed, 0 failed" $(QPP_BUILD)/tb_stn_qpp.log

# Formal proof of the forward sequence at K = 40 and 48, outside the test target
formal-qpp:
	mkdir -p $(QPP_BUILD)/formal
	sby -f --prefix $(QPP_BUILD)/formal/qpp dv/formal/qpp/qpp.sby
