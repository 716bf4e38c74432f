YOSYS ?= yosys
STA ?= sta
BUILD ?= build

SYN_BUILD := $(BUILD)/syn
PNR_BUILD := $(BUILD)/pnr
# The layout units
PNR_UNITS := stn_siso stn_llrmem stn_dma stn_stop stn_csr stn_ratedm stn_sched stn_qpp stn_enc
SYN_SCRIPTS := syn/synth.tcl

SYN_SOURCES_stn_top := -f rtl/top/stn_top.f
SYN_SOURCES_stn_siso := rtl/pkg/stn_pkg.sv -f rtl/prim/prim.f -f rtl/esd/esd.f -f rtl/siso/siso.f
# File lists may name other lists with -f, one level deep
SYN_LIST = $(shell awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } { print }' $(1))
SYN_RTL_stn_top := $(call SYN_LIST,rtl/top/stn_top.f)
SYN_RTL_stn_siso := rtl/pkg/stn_pkg.sv $(call SYN_LIST,rtl/prim/prim.f rtl/esd/esd.f rtl/siso/siso.f)

.PHONY: synth timing-siso timing pnr pnr-signoff pnr-ports syn-pdk budgets budget-table

syn-pdk:
	@test -n "$(PDK_ROOT)" && test -d "$(PDK_ROOT)/ihp-sg13g2" || \
	  { echo "PDK_ROOT must point to a PDK folder that holds ihp-sg13g2"; exit 1; }

# PORT BUDGETS
# Every net of stn_top against the unit port budgets that the layouts are
# signed off with, and the clock-gate insertion delay against its budget
BUDGET_BUILD := $(BUILD)/budgets
BUDGET_TABLE := syn/orfs/budgets.tsv

# Each run has its own folder, so layouts started together do not share one.
# The units are flattened in parallel for their paths from inputs to outputs.
budgets: | syn-pdk
	@out=$$(mkdir -p $(BUDGET_BUILD) && mktemp -d $(BUDGET_BUILD)/check.XXXXXX) && \
	pids= && for unit in $(PNR_UNITS); do \
	  BUDGET_UNIT=$$unit BUDGET_JSON=$$out/$$unit.json $(YOSYS) -q -l $$out/$$unit.log -c syn/budgets.tcl & \
	  pids="$$pids $$!"; \
	done && \
	BUDGET_JSON=$$out/stn_top.json $(YOSYS) -q -l $$out/yosys.log -c syn/budgets.tcl && \
	for pid in $$pids; do wait $$pid || { echo "budgets: a unit did not elaborate, see $$out"; exit 1; }; done && \
	$(PYTHON) syn/budgets.py $$out/stn_top.json $(BUDGET_TABLE) $$out && \
	BUDGET_OUT=$$out STN_BUDGETS=$(BUDGET_TABLE) $(STA) -no_splash -exit syn/budgets_gate.tcl && \
	rm -rf $$out

# The unit port rows of the table, from the port paths of every unit after
# the flow's synthesis. make pnr-ports or make pnr in the same folders
# continues from that synthesis.
BUDGET_DELAYS := $(addprefix $(BUDGET_BUILD)/delays_,$(addsuffix .txt,$(PNR_UNITS)))

$(BUDGET_BUILD)/delays_%.txt: $(SYN_RTL_stn_top) syn/orfs/port_delays.tcl | syn-pdk
	@mkdir -p $(BUDGET_BUILD) $(PNR_BUILD)/$*
	@$(call PNR_TABLE_FRESH,$*)
	cd $(PNR_BUILD)/$* && \
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/orfs/config.mk) STN_TOP=$* synth > synth.log 2>&1 && \
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/orfs/config.mk) STN_TOP=$* \
	  run RUN_SCRIPT=$(abspath syn/orfs/port_delays.tcl) RUN_LOG_NAME_STEM=port_delays \
	  STN_DELAYS=$(abspath $@) > port_delays.log 2>&1 || { tail -20 $(PNR_BUILD)/$*/port_delays.log; exit 1; }

budget-table: $(BUDGET_DELAYS)
	@BUDGET_JSON=$(BUDGET_BUILD)/stn_top.json $(YOSYS) -q -l $(BUDGET_BUILD)/yosys.log -c syn/budgets.tcl
	@cd syn && $(PYTHON) budget_table.py $(abspath $(BUDGET_BUILD))/stn_top.json orfs/budgets.tsv $(abspath $(BUDGET_BUILD))
	@$(MAKE) --no-print-directory budgets

# SYNTHESIS
SYN_RUN = @mkdir -p $(SYN_BUILD); \
	top=$(basename $(@F)); \
	echo "synthesis of $$top"; \
	SYN_TOP=$$top SYN_SOURCES="$(SYN_SOURCES_$(basename $(@F)))" SYN_OUT=$(SYN_BUILD) \
	  SYN_YOSYS=$(YOSYS) TMPDIR=/tmp \
	  $(YOSYS) -q -l $(SYN_BUILD)/synth_$$top.log -c syn/synth.tcl && \
	cat $(SYN_BUILD)/area_$$top.txt

$(SYN_BUILD)/stn_top.v: $(SYN_SCRIPTS) $(SYN_RTL_stn_top) | syn-pdk
	$(SYN_RUN)

$(SYN_BUILD)/stn_siso.v: $(SYN_SCRIPTS) $(SYN_RTL_stn_siso) | syn-pdk
	$(SYN_RUN)

synth: $(SYN_BUILD)/stn_top.v

# PRE-LAYOUT TIMING
STA_RUN = @top=$(basename $(<F)); \
	STA_TOP=$$top STA_OUT=$(SYN_BUILD) STN_BUDGETS=$(BUDGET_TABLE) $(STA) -no_splash -exit syn/timing.tcl > $(SYN_BUILD)/sta_$$top.log 2>&1 || \
	  { tail -20 $(SYN_BUILD)/sta_$$top.log; exit 1; }; \
	echo "$(SYN_BUILD)/timing_$$top.txt"; \
	grep -E "^(worst|total|setup|max) " $(SYN_BUILD)/timing_$$top.txt

timing-siso: $(SYN_BUILD)/stn_siso.v
	$(STA_RUN)

timing: $(SYN_BUILD)/stn_top.v
	$(STA_RUN)

# LAYOUT
# The flow runs in its own work folder, and every output stays there. The
# corner report reads the routed design back with its parasitics, and
# pnr_report.py turns it and the flow's own reports into one table row.
# The flow reads the budget table once, when it writes 1_synth.sdc, and does
# not know the table as a source, so a newer table sends it back there.
PNR_RESULTS = $(PNR_BUILD)/$(1)/results/ihp-sg13g2/$(1)/base
PNR_TABLE_FRESH = results=$(call PNR_RESULTS,$(1)); \
	if [ -f $$results/1_synth.sdc ] && [ $(BUDGET_TABLE) -nt $$results/1_synth.sdc ]; then \
	  rm -f $$results/1_synth.odb $$results/1_synth.sdc; fi

PNR_FLOW = $(PNR_TABLE_FRESH) && cd $(PNR_BUILD)/$(1) && date > pnr_time.txt && \
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/orfs/config.mk) STN_TOP=$(1) && \
	date >> pnr_time.txt && \
	$(call PNR_SIGNOFF,$(1))

# The corner report always applies the budget table as it is now
PNR_SIGNOFF = cd $(abspath $(PNR_BUILD))/$(1) && \
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/orfs/config.mk) STN_TOP=$(1) \
	  run RUN_SCRIPT=$(abspath syn/orfs/corners.tcl) > corners.log 2>&1 && \
	{ $(PYTHON) $(abspath syn/pnr_report.py) . $(1) > pnr_row.txt; status=$$?; cat pnr_row.txt; exit $$status; }

# One unit a run, chosen by UNIT
UNIT ?= stn_siso

PNR_CHECK = @test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts/flow"; exit 1; }; \
	case " $(PNR_UNITS) " in *" $(UNIT) "*) ;; *) echo "UNIT must be one of $(PNR_UNITS)"; exit 1 ;; esac; \
	mkdir -p $(PNR_BUILD)/$(UNIT)

pnr: budgets | syn-pdk
	$(PNR_CHECK)
	$(call PNR_FLOW,$(UNIT))

# Sign-off of a routed unit again, after a change of the budget table
pnr-signoff: budgets | syn-pdk
	$(PNR_CHECK)
	@test -f $(call PNR_RESULTS,$(UNIT))/6_final.odb || { echo "no routed $(UNIT) in $(PNR_BUILD)/$(UNIT)"; exit 1; }
	$(call PNR_SIGNOFF,$(UNIT))

# PORT PATHS
# The flow's own synthesis of the unit, timed with the constraint file before
# layout. A path between a port and a register with less setup slack than
# PNR_PORT_MARGIN rarely survives routing, so the target fails on one. make
# pnr in the same folder continues from this synthesis.
PNR_PORT_MARGIN ?= 1.5
PNR_PORTS_REPORT = $(PNR_BUILD)/$(UNIT)/reports/ihp-sg13g2/$(UNIT)/base/ports.txt

pnr-ports: budgets | syn-pdk
	$(PNR_CHECK)
	@rm -f $(PNR_PORTS_REPORT)
	@$(call PNR_TABLE_FRESH,$(UNIT))
	cd $(PNR_BUILD)/$(UNIT) && \
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/orfs/config.mk) STN_TOP=$(UNIT) synth && \
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/orfs/config.mk) STN_TOP=$(UNIT) \
	  run RUN_SCRIPT=$(abspath syn/orfs/ports.tcl) RUN_LOG_NAME_STEM=ports STN_PORT_MARGIN=$(PNR_PORT_MARGIN) \
	  > ports.log 2>&1 || { tail -20 $(PNR_BUILD)/$(UNIT)/ports.log; exit 1; }
	@test -f $(PNR_PORTS_REPORT) || { echo "no port-path report, see $(PNR_BUILD)/$(UNIT)/ports.log"; exit 1; }
	@cat $(PNR_PORTS_REPORT)
	@awk '/ under .* ns: [0-9]+$$/ { total += $$NF; lines++ } \
	  END { if (lines != 3) { print "pnr-ports: incomplete report"; exit 1 } \
	        if (total > 0) { print "$(UNIT): " total " port paths under $(PNR_PORT_MARGIN) ns, FAIL"; exit 1 } \
	        print "$(UNIT): no port path under $(PNR_PORT_MARGIN) ns" }' $(PNR_PORTS_REPORT)
