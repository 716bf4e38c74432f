# NETLIST TESTS
# make gls runs both on the stn_top netlist of make synth, outside CI
IVERILOG ?= iverilog
VVP ?= vvp
BUILD ?= build

GLS_DIR := dv/gls
GLS_OUT := $(BUILD)/gls
GLS_NETLIST := $(BUILD)/syn/stn_top.v
GLS_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
GLS_SRAM = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
GLS_SRAM_MODELS = -y $(GLS_SRAM) $(GLS_SRAM)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  $(GLS_SRAM)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v $(GLS_SRAM)/RM_IHPSG13_2P_core_behavioral_ideal.v
GLS_TIME = /usr/bin/time -f "%e s wall, %M kB peak" -a -o $(GLS_OUT)/times.txt

.PHONY: gls gls-test gls-reset

gls: gls-reset gls-test
	@cat $(GLS_OUT)/times.txt

# TOP-LEVEL TEST IN ICARUS
# The class-based testbench runs test gls on the RTL and records every block input and the
# model's values of every output byte and completion word. The netlist, with the PDK's cell
# and SRAM models, starts from X and is fed the same inputs and checked against those values.
$(GLS_OUT)/stimulus.txt: $(TB_SIM) | syn-pdk
	@mkdir -p $(GLS_OUT)
	$(TB_SIM) +TEST=gls +SEED=1 +verilator+seed+1 +verilator+rand+reset+2 +STN_QPP_TABLE=$(TB_QPP) \
	  +GLS_STIMULUS=$@ +GLS_EXPECT=$(GLS_OUT)/expected.txt > $(GLS_OUT)/gls_rtl.log 2>&1; true
	@grep -q "^TEST gls SEED 1: PASS" $(GLS_OUT)/gls_rtl.log || { tail -20 $(GLS_OUT)/gls_rtl.log; exit 1; }

$(GLS_OUT)/replay.vvp: $(GLS_NETLIST) $(GLS_DIR)/stn_gls_replay_tb.sv | syn-pdk
	@mkdir -p $(GLS_OUT)
	@echo "gls: Icarus build of the netlist test" >> $(GLS_OUT)/times.txt
	$(GLS_TIME) $(IVERILOG) -g2012 -gno-specify -DFUNCTIONAL -s stn_gls_replay_tb -o $@ \
	  $(GLS_DIR)/stn_gls_replay_tb.sv $(GLS_NETLIST) $(GLS_CELLS)/verilog/sg13g2_stdcell.v \
	  $(GLS_CELLS)/verilog/sg13g2_udp.v $(GLS_SRAM_MODELS) > $(GLS_OUT)/replay_build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(GLS_OUT)/replay_build.log | tail -20; exit 1; }

gls-test: $(GLS_OUT)/replay.vvp $(GLS_OUT)/stimulus.txt
	@echo "gls: netlist test" >> $(GLS_OUT)/times.txt
	$(GLS_TIME) $(VVP) -n $< +STIMULUS=$(GLS_OUT)/stimulus.txt +EXPECT=$(GLS_OUT)/expected.txt \
	  > $(GLS_OUT)/gls_test.log 2>&1; true
	@tail -3 $(GLS_OUT)/gls_test.log
	@grep -q "^GLS TEST: PASS" $(GLS_OUT)/gls_test.log

# RESET FROM X IN ICARUS
# The PDK's cell and SRAM models, every flop and memory word at X until reset
$(GLS_OUT)/gls_gate_enables.vh: $(GLS_NETLIST) $(GLS_DIR)/gate_enables.py
	@mkdir -p $(GLS_OUT)
	$(PYTHON) $(GLS_DIR)/gate_enables.py $< stn_top u_dut > $@

$(GLS_OUT)/reset.vvp: $(GLS_NETLIST) $(GLS_OUT)/gls_gate_enables.vh $(GLS_DIR)/stn_gls_reset_tb.sv | syn-pdk
	@echo "gls: Icarus build of the reset check" >> $(GLS_OUT)/times.txt
	$(GLS_TIME) $(IVERILOG) -g2012 -gno-specify -DFUNCTIONAL -I $(GLS_OUT) -s stn_gls_reset_tb -o $@ \
	  $(GLS_DIR)/stn_gls_reset_tb.sv $(GLS_NETLIST) $(GLS_CELLS)/verilog/sg13g2_stdcell.v \
	  $(GLS_CELLS)/verilog/sg13g2_udp.v $(GLS_SRAM_MODELS) > $(GLS_OUT)/reset_build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(GLS_OUT)/reset_build.log | tail -20; exit 1; }

gls-reset: $(GLS_OUT)/reset.vvp
	@echo "gls: reset check" >> $(GLS_OUT)/times.txt
	$(GLS_TIME) $(VVP) -n $< > $(GLS_OUT)/gls_reset.log 2>&1; true
	@tail -3 $(GLS_OUT)/gls_reset.log
	@grep -q "^GLS RESET: PASS" $(GLS_OUT)/gls_reset.log
