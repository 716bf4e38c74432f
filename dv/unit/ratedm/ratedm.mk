VERILATOR ?= verilator
BUILD ?= build
RTL_PKG ?= rtl/pkg/stn_pkg.sv

RATEDM_DIR := dv/unit/ratedm
RATEDM_BUILD := $(BUILD)/ratedm
RATEDM_SEEDS := 1 2 3
RATEDM_RUN := +verilator+rand+reset+2
RATEDM_VFLAGS := --binary --timing --assert -Wno-fatal -O2 -j 2 --timescale 1ns/1ps -Idv/model
RATEDM_RTL := $(RTL_PKG) $(shell cat rtl/prim/prim.f rtl/ratedm/ratedm.f)
RATEDM_TB := dv/model/stn_model_pkg.sv $(RATEDM_DIR)/tb_stn_ratedm.sv
RATEDM_DEPS := rtl/prim/prim.f rtl/ratedm/ratedm.f $(wildcard dv/model/*.svh)

.PHONY: test-ratedm

# Behavioural stream models with back-pressure and error injection
$(RATEDM_BUILD)/Vtb: $(RATEDM_RTL) $(RATEDM_TB) $(RATEDM_DEPS)
	@mkdir -p $(RATEDM_BUILD)
	$(VERILATOR) $(RATEDM_VFLAGS) $(COV_VFLAGS) -Mdir $(RATEDM_BUILD)/obj -o ../Vtb $(RATEDM_RTL) $(RATEDM_TB) \
	  --top-module tb_stn_ratedm > $(RATEDM_BUILD)/build.log 2>&1 || { tail -30 $(RATEDM_BUILD)/build.log; exit 1; }

# The same testbench through stn_dma and an AXI4 memory of one-cycle latency, for the load budget
RATEDM_DMA_PROPS := dv/formal/dma/stn_dma_props.sv

$(RATEDM_BUILD)/Vtb_dma: $(RATEDM_RTL) $(shell cat rtl/dma/dma.f) $(RATEDM_TB) $(RATEDM_DEPS) rtl/dma/dma.f $(RATEDM_DMA_PROPS)
	@mkdir -p $(RATEDM_BUILD)
	$(VERILATOR) $(RATEDM_VFLAGS) $(COV_VFLAGS) +define+RATEDM_DMA -Mdir $(RATEDM_BUILD)/obj_dma -o ../Vtb_dma \
	  $(RATEDM_RTL) $(shell cat rtl/dma/dma.f) $(RATEDM_DMA_PROPS) $(RATEDM_TB) \
	  --top-module tb_stn_ratedm > $(RATEDM_BUILD)/build_dma.log 2>&1 || { tail -30 $(RATEDM_BUILD)/build_dma.log; exit 1; }

# $(1) binary, $(2) log name, $(3) seed
define ratedm_run
	$(1) $(RATEDM_RUN) +verilator+seed+$(3) +SEED=$(3) +verilator+coverage+file+$(RATEDM_BUILD)/$(2).cov.dat \
	  > $(RATEDM_BUILD)/$(2).log 2>&1 \
	  || { grep -E "FAIL|Assertion|Error" $(RATEDM_BUILD)/$(2).log | head -20; tail -3 $(RATEDM_BUILD)/$(2).log; exit 1; }
	@grep -E "MEASURE| passed, " $(RATEDM_BUILD)/$(2).log

endef

test-ratedm: $(RATEDM_BUILD)/Vtb $(RATEDM_BUILD)/Vtb_dma
	$(foreach seed,$(RATEDM_SEEDS),$(call ratedm_run,$(RATEDM_BUILD)/Vtb,seed_$(seed),$(seed)))
	$(call ratedm_run,$(RATEDM_BUILD)/Vtb_dma,dma_seed_1,1)

TESTS += test-ratedm
