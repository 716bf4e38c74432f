# FRAME ERROR RATE OF THE MODEL, outside CI
FER_DIR := $(BUILD)/model/fer
FER_SRCS := $(RTL_PKG) dv/model/stn_model_pkg.sv dv/model/stn_fer.sv
FER_ARGS ?= +FER_K=6144 +FER_FRAMES=100 +FER_ITER=6 +FER_START=-4.6 +FER_STEP=0.1 +FER_POINTS=8

.PHONY: fer-model

$(FER_DIR)/Vstn_fer: $(FER_SRCS) $(wildcard dv/model/*.svh)
	@mkdir -p $(FER_DIR)
	$(VERILATOR) $(VFLAGS_COMMON) --binary -j 2 -CFLAGS -O2 -Idv/model \
	  --top-module stn_fer -Mdir $(FER_DIR) $(FER_SRCS)

fer-model: $(FER_DIR)/Vstn_fer
	$(FER_DIR)/Vstn_fer +verilator+seed+1 +verilator+quiet $(FER_ARGS)
