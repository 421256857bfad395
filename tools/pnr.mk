# Layout of the synthesized netlist under OpenROAD-flow-scripts, with laypnr as the flow's
# openroad. The flow's own Makefile runs in place from FLOW_HOME and works in PNR_DIR.

PNR_DIR ?= $(abspath $(BUILD_DIR))/pnr
PNR_CORES ?= 4
PNR_TARGET ?= finish
PNR_NETLIST ?= $(abspath $(BUILD_DIR))/synth/kor_d2d_adapter.v
PNR_RESULTS = $(PNR_DIR)/results/asap7/kor_d2d_adapter/base

PNR_FLOW = cd $(PNR_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(REPO_DIR)/syn/config.mk \
	WORK_HOME=$(PNR_DIR) \
	OPENROAD_EXE=$(or $(shell command -v $(LAYPNR)),$(error $(LAYPNR) not found)) \
	SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
	NUM_CORES=$(PNR_CORES) \
	POST_FLOORPLAN_TCL=$(REPO_DIR)/tools/pnr_follow_tree.tcl

PNR_CHECK = python3 $(TOOLS_DIR)/pnr_check.py
