VERILATOR ?= verilator
BUILD ?= build
RTL_PKG ?= rtl/pkg/stn_pkg.sv
VFLAGS_COMMON ?= --timing --assert -Wno-fatal -O2

DMA_BUILD := $(BUILD)/dma
DMA_SEED ?= 1
DMA_RTL := $(RTL_PKG) $(shell cat rtl/prim/prim.f) $(shell cat rtl/dma/dma.f)
DMA_TB := dv/unit/dma/stn_dma_if.sv dv/unit/dma/stn_dma_tb_pkg.sv dv/unit/dma/tb_stn_dma.sv
DMA_SIM := $(DMA_BUILD)/Vtb_stn_dma

TESTS += test-dma

.PHONY: test-dma lint-dma

$(DMA_SIM): $(DMA_RTL) $(DMA_TB) dv/unit/dma/dma.mk
	@mkdir -p $(DMA_BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) $(COV_VFLAGS) --binary -j 2 --timescale 1ns/1ps -Wno-UNUSEDPARAM --top-module tb_stn_dma \
	  -Mdir $(DMA_BUILD) -o Vtb_stn_dma $(DMA_RTL) $(DMA_TB) > $(DMA_BUILD)/build.log 2>&1 \
	  || { tail -30 $(DMA_BUILD)/build.log; exit 1; }

test-dma: $(DMA_SIM)
	$(DMA_SIM) +verilator+rand+reset+2 +verilator+seed+$(DMA_SEED) +verilator+coverage+file+$(DMA_BUILD)/test.cov.dat \
	  > $(DMA_BUILD)/test.log 2>&1; \
	  status=$$?; cat $(DMA_BUILD)/test.log; \
	  test $$status -eq 0 && grep -q '^[0-9]* passed, 0 failed$$' $(DMA_BUILD)/test.log

# The package constants of other units are unused here
lint-dma:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module stn_dma $(DMA_RTL)
