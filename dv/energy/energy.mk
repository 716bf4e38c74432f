# ENERGY TARGET, outside CI
ENERGY_DIR ?= $(BUILD)/energy_run
ENERGY_SEEDS ?= 1 2 3 4 5 6
ENERGY_JOBS ?= 16
ENERGY_ES_N0 ?= -4.26
ENERGY_THRESH ?= 80
ENERGY_START ?= 4
ENERGY_PARALLEL ?= 3
ENERGY_STOP ?= crc
ENERGY_SIGN ?= 3
ENERGY_LIMIT ?= 8

.PHONY: energy

energy: $(TB_SIM)
	$(PYTHON) dv/energy/energy.py --sim $< --out $(ENERGY_DIR) --seeds $(ENERGY_SEEDS) \
	  --jobs $(ENERGY_JOBS) --es-n0 $(ENERGY_ES_N0) --thresh $(ENERGY_THRESH) \
	  --start $(ENERGY_START) --stop $(ENERGY_STOP) --sign $(ENERGY_SIGN) --limit $(ENERGY_LIMIT) \
	  --parallel $(ENERGY_PARALLEL) --qpp dv/tests/fixtures/lte_qpp.txt

# FRAME REPLAY WITH ITS DECISIONS, outside CI
ESD_DIAG_DIR := $(BUILD)/esd_diag
ESD_DIAG_SRCS := $(RTL_PKG) dv/model/stn_model_pkg.sv dv/energy/stn_esd_diag.sv

$(ESD_DIAG_DIR)/Vstn_esd_diag: $(ESD_DIAG_SRCS) $(wildcard dv/model/*.svh)
	@mkdir -p $(ESD_DIAG_DIR)
	$(VERILATOR) $(VFLAGS_COMMON) --binary -j 2 -CFLAGS -O2 -Idv/model \
	  --top-module stn_esd_diag -Mdir $(ESD_DIAG_DIR) $(ESD_DIAG_SRCS)

# EARLY-STATE-DECISION STUDY OF THE MODEL, outside CI
# Every setting decodes the same frames as the run without early state decision.
ESD_STUDY_NAME ?= esd_study
ESD_STUDY_STOP ?= crc
ESD_STUDY_LIMIT ?= 8
ESD_STUDY_SIGN ?= 3
ESD_STUDY_ES_N0 ?= -4.26
ESD_STUDY_FRAMES ?= 1000
ESD_STUDY_THRESHOLDS ?= 50 80
ESD_STUDY_STARTS ?= 4
ESD_STUDY_RADIX ?= 2
ESD_STUDY_ARGS ?=

.PHONY: esd-study esd-loss iter-study

esd-study: $(FER_DIR)/Vstn_fer
	$(PYTHON) dv/energy/esd_study.py --model $< --out $(BUILD)/esd_study --name $(ESD_STUDY_NAME) \
	  --stop $(ESD_STUDY_STOP) --limit $(ESD_STUDY_LIMIT) --sign $(ESD_STUDY_SIGN) --es-n0 $(ESD_STUDY_ES_N0) \
	  --frames $(ESD_STUDY_FRAMES) --thresholds $(ESD_STUDY_THRESHOLDS) --starts $(ESD_STUDY_STARTS) \
	  --jobs $(ENERGY_PARALLEL) --radix $(ESD_STUDY_RADIX) $(ESD_STUDY_ARGS)

# first wrong decision of every frame that the study lost at threshold ESD_LOSS_THRESH
ESD_LOSS_THRESH ?= 50
ESD_LOSS_START ?= 4

esd-loss: $(ESD_DIAG_DIR)/Vstn_esd_diag
	$(PYTHON) dv/energy/esd_loss.py --diag $< --lost $(BUILD)/esd_study/$(ESD_STUDY_NAME)_lost.txt \
	  --out $(BUILD)/esd_study/$(ESD_STUDY_NAME)_class.txt --stop $(ESD_STUDY_STOP) --limit $(ESD_STUDY_LIMIT) \
	  --sign $(ESD_STUDY_SIGN) --thresh $(ESD_LOSS_THRESH) --start $(ESD_LOSS_START) \
	  --setting T$(ESD_LOSS_THRESH)_S$(ESD_LOSS_START) --jobs $(ENERGY_PARALLEL)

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
