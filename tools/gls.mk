# Simulator commands for the gate-level runs (included by tools.mk)

GLS_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v

# Timing views of the macros, read for their pins and arcs
GLS_MACRO_LIBS ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

# The netlist is one flat module named after the design top. It is renamed so that the RTL
# of the partner adapter can be read beside it: $(call gls_rename,netlist,renamed netlist)
GLS_NETLIST_TOP := kor_d2d_adapter_netlist
gls_rename = sed -e '1,20s/^module kor_d2d_adapter(/module $(GLS_NETLIST_TOP)(/' $(1) > $(2)

# $(call sim_gls_cocotb,file list,top,defines,seed)
# The netlist runs in four states from time zero with the cells' specify blocks off. The
# random start state of sim.mk names the RTL module, so it reaches only the RTL partner.
sim_gls_cocotb = PYGPI_PYTHON_BIN=$(SIM_PYTHON) GPI_USERS="$(SIM_GPI_USERS)" \
	$(POPPY) sim --timescale 1ns/1ps -vpi $(SIM_VPI) --seed $(4) $(call SIM_RANDOM_INIT,$(4)) \
	-nospecify $(foreach model,$(GLS_CELL_MODELS),-v $(model)) \
	$(foreach define,$(3),-D $(define)) -f $(1) --top $(2)

# $(call sim_gls_plain,file list,top,seed): a self-checking SystemVerilog test alone
sim_gls_plain = $(POPPY) sim --timescale 1ns/1ps --seed $(3) -f $(1) --top $(2)

# $(call sim_gls_x_cocotb,file list,top,defines,seed)
# As sim_gls_cocotb for a testbench that holds no RTL design, so every flop starts from X.
sim_gls_x_cocotb = PYGPI_PYTHON_BIN=$(SIM_PYTHON) GPI_USERS="$(SIM_GPI_USERS)" \
	$(POPPY) sim --timescale 1ns/1ps -vpi $(SIM_VPI) --seed $(4) \
	-nospecify $(foreach model,$(GLS_CELL_MODELS),-v $(model)) \
	$(foreach define,$(3),-D $(define)) -f $(1) --top $(2)
