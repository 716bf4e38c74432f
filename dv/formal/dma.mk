# FORMAL CHECKS OF STN_DMA
# The property checker is bound into every stn_dma of the unit testbench as well.
DMA_PROPS := dv/formal/dma/stn_dma_props.sv
DMA_TB += $(DMA_PROPS)
$(DMA_SIM): $(DMA_PROPS)

# Every task must end in PASS, so a counterexample, an error or a time-out fails the target.
# formal-dma-streams holds the proofs at the product read buffer sizes and the bounded runs
# from reset, which take too long for CI.
DMA_FORMAL := $(BUILD)/dma_formal
DMA_FORMAL_TASKS := outstanding cover reads0 reads1 reads2 writes0 writes1 writes2
DMA_FORMAL_STREAM_TASKS := reads0_full reads1_full reads16 reads16_cover writes writes_cover
DMA_FORMAL_JOBS ?= 4

.PHONY: formal-dma formal-dma-streams

define dma_formal_run
	@rm -rf $(DMA_FORMAL)/$(1) && mkdir -p $(DMA_FORMAL)/$(1)
	sby -f -j $(DMA_FORMAL_JOBS) --prefix $(DMA_FORMAL)/$(1)/dma dv/formal/dma/dma.sby $(2) \
	  > $(DMA_FORMAL)/$(1)/sby.log 2>&1; status=$$?; \
	  grep "summary: Elapsed clock\|DONE" $(DMA_FORMAL)/$(1)/sby.log; \
	  for task in $(2); do \
	    grep -q "^PASS" $(DMA_FORMAL)/$(1)/dma_$$task/status 2>/dev/null || \
	      { echo "$(1): $$task did not pass"; exit 1; }; \
	  done; exit $$status
endef

formal-dma:
	$(call dma_formal_run,formal-dma,$(DMA_FORMAL_TASKS))

formal-dma-streams:
	$(call dma_formal_run,formal-dma-streams,$(DMA_FORMAL_STREAM_TASKS))
