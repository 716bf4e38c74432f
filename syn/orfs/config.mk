STN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
STN_TOP ?= stn_siso

export DESIGN_NAME = $(STN_TOP)
export DESIGN_NICKNAME = $(STN_TOP)
export PLATFORM = ihp-sg13g2

# SOURCES
# Every top reads the whole file list, and slang elaborates only the
# hierarchy below STN_TOP. A list may name other lists with -f, one level deep.
STN_LIST = $(shell cd $(STN_ROOT) && awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } { print }' $(1))
STN_FILES := $(call STN_LIST,rtl/top/stn_top.f)

export VERILOG_FILES = $(addprefix $(STN_ROOT)/,$(STN_FILES))
export SDC_FILE = $(STN_ROOT)/syn/orfs/constraint.sdc
export STN_BUDGETS = $(STN_ROOT)/syn/orfs/budgets.tsv
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# SRAM MACROS
# Every macro the wrappers can pick is offered, and only the instantiated ones are placed
STN_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
STN_MACROS := $(patsubst $(STN_SRAM)/lef/%.lef,%,$(wildcard $(STN_SRAM)/lef/RM_IHPSG13_*_bm_bist.lef \
  $(STN_SRAM)/lef/RM_IHPSG13_2P_64x*_c2.lef))

export ADDITIONAL_LEFS = $(foreach m,$(STN_MACROS),$(STN_SRAM)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(STN_MACROS),$(STN_SRAM)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(STN_MACROS),$(STN_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(STN_MACROS),$(STN_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(STN_MACROS),$(STN_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)

# CORNERS
# Setup is signed off at the slow corner and hold at the fast one
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# FLOORPLAN
export CORE_UTILIZATION = 35

# stn_sched ended at 52% after its hold repairs, and one run stopped in the
# global route after the repair of setup and hold with GRT-0232 (congestion)
ifeq ($(STN_TOP),stn_sched)
export CORE_UTILIZATION = 30
endif

# The outer power ring ends 1 um inside the die edge, with a via stack at
# every Metal1 rail, and a Metal3 pin in line with a rail has no way past it.
# The first routed stn_dma, with 991 ports, kept 50 such spacing faults
# through every router iteration. It and stn_ratedm, whose placed pins had 55
# in line with a rail on the east edge alone, leave 25 um around the core, and
# so does stn_stop, whose router spent 22 iterations on eight such faults
# between o_out_data pins and the ring.
ifneq ($(filter $(STN_TOP),stn_dma stn_ratedm stn_stop),)
export CORE_MARGIN = 25
endif
export CORE_ASPECT_RATIO = 1
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(STN_ROOT)/syn/orfs/pdn.tcl

# PLACEMENT AND ROUTING
export PLACE_DENSITY_LB_ADDON = 0.15
export TNS_END_PERCENT = 100

# The repair after global routing of stn_siso and stn_llrmem stops in the
# router with GRT-0183 (heap underflow in the 3D maze route, an OpenROAD
# fault), so these units keep the repair after clock-tree synthesis only and
# are signed off after routing like every other unit
ifneq ($(filter $(STN_TOP),stn_siso stn_llrmem),)
export SKIP_INCREMENTAL_REPAIR = 1
endif

# The macro placer stacked the three state-metric macros of stn_siso with
# their pin edges in the channels between them, which the halos keep free of
# cells, and the routed run failed on slew at those pins. The macros of that
# unit are therefore placed on the core edges, pins towards the open core.
# A square core left two boundary-metric macros and the decided-state macro in
# a row across the middle, and two of the decided-state macro's inputs failed
# the slew limit there. A core twice as wide as high has room for all nine
# macros on its top and bottom edges.
ifeq ($(STN_TOP),stn_siso)
export MACRO_PLACEMENT_TCL = $(STN_ROOT)/syn/orfs/macro_edges.tcl
export CORE_ASPECT_RATIO = 0.5
endif

# The global routes of these units have no overflow, but without padding the
# detailed router started with thousands of Metal2 shorts and spacing faults at
# the pins of abutting cells, about one a net in stn_qpp, and 20,520 in
# stn_siso and 14,364 in stn_csr after the first iteration. Padding every cell
# by two sites on each side in global placement and one in detailed placement
# leaves room for that pin access.
ifneq ($(filter $(STN_TOP),stn_siso stn_qpp stn_csr stn_stop stn_dma stn_ratedm),)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif

# The hold repair inserts delay cells only where a path keeps this much setup
# slack. With no margin it filled input paths of stn_dma, stn_stop and
# stn_ratedm up to zero slack on the estimated wires, and routing took them
# 0.2 to 1.0 ns below. stn_siso, whose last repair is the one after clock-tree
# synthesis, needs it for the same reason on every path.
export SETUP_SLACK_MARGIN = 0.4

# The routed hold slack at SRAM macro inputs fell 0.26 ns (stn_csr) and
# 0.46 ns (stn_siso) below the estimate of the last hold repair. These two
# units add a hold uncertainty at the macro clock pins (constraint.sdc), so
# the repair aims further past zero at the macro inputs alone. A margin of
# 0.4 ns on the whole of stn_csr had stopped its clock-tree repair after
# 6,726 delay cells.
ifeq ($(STN_TOP),stn_siso)
export STN_MACRO_HOLD_UNCERTAINTY = 0.5
endif

# The estimated parasitics of both hold repairs put the clock of a unit's
# registers later than the routed parasitics do: at the fast corner 1.09
# against 0.54 ns at an output register of stn_siso after clock-tree
# synthesis, and hold slack of 0.12 and 0.06 ns after global routing became
# -0.41 ns in stn_dma and -0.24 ns in stn_sched after detailed routing, all
# on register-to-output paths. The repairs therefore aim 0.6 ns further on
# every path from a register to an output (port_budgets.tcl). corners.tcl
# takes it out again. With 0.6 ns, stn_stop, stn_llrmem and stn_dma still
# routed 0.06 to 0.12 ns short of hold on such paths, so they aim 0.9 ns
# further, and so do stn_csr and stn_sched.
export STN_OUTPUT_HOLD_MARGIN = 0.6
ifneq ($(filter $(STN_TOP),stn_stop stn_llrmem stn_dma stn_csr stn_sched),)
export STN_OUTPUT_HOLD_MARGIN = 0.9
endif
ifeq ($(STN_TOP),stn_csr)
export STN_MACRO_HOLD_UNCERTAINTY = 0.4
endif

# The first global route of stn_llrmem ended with 78 overflowed edges, all in the
# channels at the pin edges of its 56 macros. A 40 um halo widens those channels.
ifeq ($(STN_TOP),stn_llrmem)
export MACRO_PLACE_HALO = 40 40
endif

# The antenna repair after global routing of the padded stn_csr stopped in the
# router with the same GRT-0183 fault, so that unit repairs antennas after
# detailed routing only
ifeq ($(STN_TOP),stn_csr)
export MAX_REPAIR_ANTENNAS_ITER_GRT =
endif

# SRAM macro inputs allow 0.595 ns of slew at the slow corner and 0.38 ns at
# the fast one, against 2.5 ns for the cells. repair_design meets the limits on
# estimated wires only, and the routed stn_llrmem still had 44 slew and 19
# capacitance violations on macro input nets. The repair therefore aims 30% under
# the slew limit and 20% under the capacitance limit in the two units whose
# macro inputs failed.
ifneq ($(filter $(STN_TOP),stn_llrmem stn_siso stn_dma),)
export SLEW_MARGIN = 30
export CAP_MARGIN = 20
endif

# stn_llrmem, also without that repair, routed five enable and address pins
# of word-1 and word-2 macros at up to 0.71 ns with the repair aiming 30%
# under the limit, so it aims 50% under.
ifeq ($(STN_TOP),stn_llrmem)
export SLEW_MARGIN = 50
endif

# stn_siso, without a repair after global routing, routed two address pins of
# a state-metric macro at 0.66 ns against 0.595 ns, each driven by a delay
# cell of the hold repair. The units without that repair run repair_design
# again after the hold repair of clock-tree synthesis.
ifneq ($(filter $(STN_TOP),stn_siso stn_llrmem),)
export POST_CTS_TCL = $(STN_ROOT)/syn/orfs/post_cts.tcl
endif

# With these margins the routed stn_llrmem still had 0.07 pF on a read-data
# output of an extrinsic macro, against its 0.064 pF limit, and stn_siso the
# same on a pin of its decided-state macro, so both units repair capacitance
# 40% under the limit. The routed stn_csr had 0.08 pF on two read-data outputs
# of its ring macro, each with one load about 340 um away, and takes the same
# margin.
ifneq ($(filter $(STN_TOP),stn_llrmem stn_siso stn_csr stn_dma),)
export CAP_MARGIN = 40
endif

# stn_dma, with its read buffers in macros since release 1.0, routed with one
# slew violation on a macro data input and eight capacitance violations on
# macro read-data outputs (0.07 to 0.09 pF), so it takes the same margins.

# The flow places a tie cell beside its load before the macros are placed, and
# global placement then moves it anywhere. The routed stn_llrmem had tie cells
# up to 2.5 mm from the macro pins they hold (bit masks, BIST inputs, unused
# data bits), and all its slew violations were on those wires. The ties are
# therefore placed beside their loads again after global placement.
export POST_GLOBAL_PLACE_TCL = $(STN_ROOT)/syn/orfs/ties.tcl

# Decap cells break rule M1.b in the KLayout deck, so filler cells only
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
