# ENERGY TARGET, outside CI
ENERGY_DIR := $(BUILD)/energy_run
ENERGY_SEEDS ?= 1 2 3 4 5 6
ENERGY_JOBS ?= 16
ENERGY_ES_N0 ?= -4.26
ENERGY_THRESH ?= 50
ENERGY_START ?= 4
ENERGY_PARALLEL ?= 4

.PHONY: energy

energy: $(TB_SIM)
	$(PYTHON) dv/energy/energy.py --sim $< --out $(ENERGY_DIR) --seeds $(ENERGY_SEEDS) \
	  --jobs $(ENERGY_JOBS) --es-n0 $(ENERGY_ES_N0) --thresh $(ENERGY_THRESH) \
	  --start $(ENERGY_START) --parallel $(ENERGY_PARALLEL) --qpp dv/tests/fixtures/lte_qpp.txt

# EARLY-STATE-DECISION SWEEP OF THE MODEL, outside CI
ESD_STUDY_FRAMES ?= 1000
ESD_STUDY_ES_N0 ?= -4.26
ESD_STUDY_THRESHOLDS ?= 20 30 40 60 80 120
ESD_STUDY_STARTS ?= 1 2 3

.PHONY: esd-study iter-study

esd-study: $(FER_DIR)/Vstn_fer
	$(PYTHON) dv/energy/esd_study.py --model $< --out $(BUILD)/esd_study --frames $(ESD_STUDY_FRAMES) \
	  --es-n0 $(ESD_STUDY_ES_N0) --thresholds $(ESD_STUDY_THRESHOLDS) --starts $(ESD_STUDY_STARTS) \
	  --jobs $(ENERGY_PARALLEL)

# ITERATION VARIANTS OF THE MODEL, outside CI
ITER_STUDY_DIR := $(BUILD)/iter_study
ITER_STUDY_ARGS ?=
ITER_STUDY_SRCS := $(RTL_PKG) dv/model/stn_model_pkg.sv dv/energy/stn_iter_study.sv

$(ITER_STUDY_DIR)/Vstn_iter_study: $(ITER_STUDY_SRCS) $(wildcard dv/model/*.svh)
	@mkdir -p $(ITER_STUDY_DIR)
	$(VERILATOR) $(VFLAGS_COMMON) --binary -j 2 -CFLAGS -O2 -Idv/model \
	  --top-module stn_iter_study -Mdir $(ITER_STUDY_DIR) $(ITER_STUDY_SRCS)

iter-study: $(ITER_STUDY_DIR)/Vstn_iter_study
	$(PYTHON) dv/energy/iter_study.py --model $< --out $(ITER_STUDY_DIR) --jobs $(ENERGY_PARALLEL) $(ITER_STUDY_ARGS)
