# Layout of the synthesized netlists under OpenROAD-flow-scripts, with laypnr as the flow's
# openroad. The flow's own Makefile runs in place from FLOW_HOME and works in the block's
# layout folder.

PNR_CORES ?= 4
PNR_TARGET ?= finish

# Adapter
PNR_DIR ?= $(abspath $(BUILD_DIR))/pnr
PNR_NETLIST ?= $(abspath $(BUILD_DIR))/synth/kor_d2d_adapter.v
PNR_RESULTS = $(PNR_DIR)/results/asap7/kor_d2d_adapter/base

# Traffic manager
PNR_TM_DIR ?= $(abspath $(BUILD_DIR))/pnr-tm
PNR_TM_NETLIST ?= $(abspath $(BUILD_DIR))/synth-tm/kor_tm.v
PNR_TM_RESULTS = $(PNR_TM_DIR)/results/asap7/kor_tm/base

# Flow command: layout folder, design config, netlist
pnr_flow = cd $(1) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(2) \
	WORK_HOME=$(1) \
	OPENROAD_EXE=$(or $(shell command -v $(LAYPNR)),$(error $(LAYPNR) not found)) \
	SYNTH_NETLIST_FILES=$(3) \
	NUM_CORES=$(PNR_CORES) \
	POST_FLOORPLAN_TCL=$(REPO_DIR)/tools/pnr_follow_tree.tcl

PNR_FLOW = $(call pnr_flow,$(PNR_DIR),$(REPO_DIR)/syn/config.mk,$(PNR_NETLIST))
PNR_TM_FLOW = $(call pnr_flow,$(PNR_TM_DIR),$(REPO_DIR)/syn/kor_tm_config.mk,$(PNR_TM_NETLIST))

# Report check: layout folder, then the design name (kor_d2d_adapter by default)
PNR_CHECK = python3 $(TOOLS_DIR)/pnr_check.py
