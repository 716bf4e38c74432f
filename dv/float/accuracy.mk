# ACCURACY BOUND, outside CI
ACCURACY_DIR := $(BUILD)/accuracy
ACCURACY_SRCS := $(RTL_PKG) dv/model/stn_model_pkg.sv dv/model/stn_fer.sv
ACCURACY_JOBS ?= 8
ACCURACY_SCALE ?= 1
ACCURACY_ESD_THRESH ?= 80
ACCURACY_ESD_START ?= 4
ACCURACY_RUNS ?= float,log_map,max_log,crc_stop,log_map_esd
ACCURACY_RADIX ?= 2
ACCURACY_ARGS ?=
# the radix-4 mode keeps its tables apart
ACCURACY_OUT := $(ACCURACY_DIR)$(if $(filter 4,$(ACCURACY_RADIX)),/radix4)

.PHONY: accuracy

$(ACCURACY_DIR)/model/Vstn_fer: $(ACCURACY_SRCS) $(wildcard dv/model/*.svh)
	@mkdir -p $(ACCURACY_DIR)/model
	$(VERILATOR) $(VFLAGS_COMMON) --binary -j 2 -CFLAGS -O2 -Idv/model \
	  --top-module stn_fer -Mdir $(ACCURACY_DIR)/model $(ACCURACY_SRCS)

accuracy: $(ACCURACY_DIR)/model/Vstn_fer
	$(PYTHON) dv/float/accuracy.py --model $< --out $(ACCURACY_OUT) --radix $(ACCURACY_RADIX) \
	  --jobs $(ACCURACY_JOBS) --scale $(ACCURACY_SCALE) \
	  --esd-thresh $(ACCURACY_ESD_THRESH) --esd-start $(ACCURACY_ESD_START) --runs $(ACCURACY_RUNS) $(ACCURACY_ARGS)
