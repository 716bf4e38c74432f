ENC_BUILD := $(BUILD)/enc
ENC_TB := $(ENC_BUILD)/tb/Vtb_stn_enc
ENC_SEEDS := 1 2

TESTS += test-enc

.PHONY: test-enc

$(ENC_TB): $(RTL_PKG) $(shell cat $(PRIM_F) rtl/qpp/qpp.f rtl/enc/enc.f) $(PRIM_F) rtl/qpp/qpp.f \
  rtl/enc/enc.f dv/unit/enc/tb_stn_enc.sv dv/unit/enc/enc.mk $(wildcard dv/model/*.sv dv/model/*.svh)
	mkdir -p $(ENC_BUILD)/tb
	$(VERILATOR) $(VFLAGS_COMMON) $(COV_VFLAGS) --binary -j 2 -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	  --top-module tb_stn_enc -Mdir $(ENC_BUILD)/tb \
	  $(RTL_PKG) -f $(PRIM_F) -f rtl/qpp/qpp.f -f rtl/enc/enc.f +incdir+dv/model \
	  dv/model/stn_model_pkg.sv dv/unit/enc/tb_stn_enc.sv > $(ENC_BUILD)/build.log 2>&1 \
	  || { tail -30 $(ENC_BUILD)/build.log; exit 1; }

# Every seed must end with no failed check
test-enc: $(ENC_TB)
	@for seed in $(ENC_SEEDS); do \
	  $(ENC_TB) +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    +verilator+coverage+file+$(ENC_BUILD)/run_$$seed.cov.dat \
	    > $(ENC_BUILD)/run_$$seed.log 2>&1; status=$$?; \
	  echo "seed $$seed"; grep "^FAIL\|^K6144_CYCLES\|^PHASES\|^JOBS\|passed, .* failed$$" $(ENC_BUILD)/run_$$seed.log; \
	  test $$status -eq 0 || { tail -20 $(ENC_BUILD)/run_$$seed.log; exit 1; }; \
	  grep -q "^tb_stn_enc: [1-9][0-9]* passed, 0 failed$$" $(ENC_BUILD)/run_$$seed.log || exit 1; \
	done
