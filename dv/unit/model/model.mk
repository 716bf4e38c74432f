# REFERENCE MODEL SELF-TEST
MODEL_TEST_DIR := $(BUILD)/model/test
MODEL_TEST_SRCS := $(RTL_PKG) dv/model/stn_model_pkg.sv dv/unit/model/tb_stn_model.sv
MODEL_TEST_DEPS := $(MODEL_TEST_SRCS) $(wildcard dv/model/*.svh)

.PHONY: test-model
TESTS += test-model

$(MODEL_TEST_DIR)/Vtb_stn_model: $(MODEL_TEST_DEPS)
	@mkdir -p $(MODEL_TEST_DIR)
	$(VERILATOR) $(VFLAGS_COMMON) --binary -j 2 -CFLAGS -O2 -Idv/model \
	  --top-module tb_stn_model -Mdir $(MODEL_TEST_DIR) $(MODEL_TEST_SRCS)

test-model: $(MODEL_TEST_DIR)/Vtb_stn_model
	$(MODEL_TEST_DIR)/Vtb_stn_model +verilator+rand+reset+2 +verilator+seed+11 +verilator+quiet
