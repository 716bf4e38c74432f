# TOP-LEVEL TESTBENCH
VERILATOR ?= verilator
BUILD ?= build
RTL_PKG ?= rtl/pkg/stn_pkg.sv
VFLAGS_COMMON ?= --timing --assert -Wno-fatal -O2

TB_DIR := dv/tb
TB_CASES := dv/tests/cases
TB_OUT := $(BUILD)/tb
TB_SIM := $(TB_OUT)/obj/Vstn_tb_top
TB_PARALLEL ?= $(shell nproc)
TB_QPP := dv/tests/fixtures/lte_qpp.txt

TB_TOP_LIST ?= $(or $(TOP_F),rtl/top/stn_top.f)
TB_MODEL_SOURCES := dv/model/stn_model_pkg.sv
TB_SOURCES := $(TB_DIR)/stn_tb_pkg.sv $(TB_DIR)/stn_tb_axil_if.sv $(TB_DIR)/stn_tb_axi_if.sv \
  $(TB_DIR)/stn_tb_axi_checker.sv $(TB_DIR)/stn_tb_top.sv
TB_DEPS := $(TB_DIR)/tb.mk $(wildcard $(TB_DIR)/*.sv $(TB_DIR)/*.svh dv/model/*.sv dv/model/*.svh rtl/*/*.sv rtl/*/*.f)
TB_SOURCES += dv/unit/esd/stn_esd_props.sv dv/unit/esd/stn_esd_bind.sv
TB_DEPS += dv/unit/esd/stn_esd_props.sv dv/unit/esd/stn_esd_bind.sv
TB_SOURCES += $(TB_DIR)/stn_tb_invariants.sv
TB_DEPS += dv/formal/common/stn_stage_ahead.svh

# Line coverage is compiled in, so make coverage reads the runs that test-top leaves. The mutant
# runner never builds this simulator.
TB_COVERAGE := --coverage-line dv/coverage/coverage.vlt
TB_DEPS += dv/coverage/coverage.vlt

TB_DUT_SOURCES := -f $(TB_TOP_LIST) $(TB_MODEL_SOURCES)

TB_VFLAGS := $(VFLAGS_COMMON) --binary --top-module stn_tb_top -Wno-lint -Wno-style \
  --timescale 1ns/1ps \
  --x-assign unique --x-initial unique +incdir+dv/model +incdir+$(TB_DIR) +incdir+dv/formal/common \
  --build-jobs $(TB_PARALLEL)
TB_RUN := $(TB_DIR)/run_list.sh

.PHONY: tb-build test-top latency latency-enc

$(TB_SIM): $(TB_DEPS)
	@mkdir -p $(TB_OUT)
	$(VERILATOR) $(TB_VFLAGS) $(TB_COVERAGE) -Mdir $(TB_OUT)/obj -o Vstn_tb_top \
	  $(TB_DUT_SOURCES) $(TB_SOURCES) > $(TB_OUT)/build.log 2>&1 \
	  || { tail -40 $(TB_OUT)/build.log; exit 1; }

tb-build: $(TB_SIM)

test-top: $(TB_SIM)
	$(TB_RUN) $(TB_SIM) $(TB_CASES)/regression.list $(TB_CASES)/known_issues.list \
	  $(TB_OUT)/logs $(TB_PARALLEL) $(TB_QPP)

latency: $(TB_SIM)
	@mkdir -p $(BUILD)/tb
	$(TB_SIM) +TEST=latency +SEED=1 +JOBS=6 +verilator+seed+1 +verilator+rand+reset+2 \
	  +STN_QPP_TABLE=$(TB_QPP) +LATENCY_FILE=$(BUILD)/tb/latency.txt \
	  +verilator+coverage+file+$(TB_OUT)/latency.cov.dat | tee $(TB_OUT)/latency.log
	$(TB_SIM) +TEST=latency_harq +SEED=1 +JOBS=6 +verilator+seed+1 +verilator+rand+reset+2 \
	  +STN_QPP_TABLE=$(TB_QPP) +LATENCY_FILE=$(BUILD)/tb/latency.txt \
	  +verilator+coverage+file+$(TB_OUT)/latency_harq.cov.dat | tee $(TB_OUT)/latency_harq.log
	@grep -q "TEST latency SEED 1: PASS" $(TB_OUT)/latency.log
	@grep -q "TEST latency_harq SEED 1: PASS" $(TB_OUT)/latency_harq.log

latency-enc: $(TB_SIM)
	@mkdir -p $(BUILD)/tb
	$(TB_SIM) +TEST=latency_enc +SEED=1 +JOBS=4 +verilator+seed+1 +verilator+rand+reset+2 \
	  +STN_QPP_TABLE=$(TB_QPP) +LATENCY_FILE=$(BUILD)/tb/latency_enc.txt \
	  +verilator+coverage+file+$(TB_OUT)/latency_enc.cov.dat | tee $(TB_OUT)/latency_enc.log
	@grep -q "TEST latency_enc SEED 1: PASS" $(TB_OUT)/latency_enc.log

TESTS += test-top
TB_SOURCES += dv/formal/dma/stn_dma_props.sv
