# Synthesis, layout, simulation and equivalence commands for the project makefiles

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(TOOLS_DIR)/..)

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

# Port views of the ASAP7 macros, read as trusted black boxes
MACRO_VIEWS := $(sort $(wildcard $(REPO_DIR)/syn/macros/*.sv))

# Elaboration check: latches, loops, undriven and multiply driven nets. The caller adds
# parameter overrides (-G NAME=VALUE) and the file list.
ELAB = $(GATESYN) lint --top kor_d2d_adapter --rules chip --no-latches \
	$(foreach view,$(MACRO_VIEWS),--ours $(view)) --empty-blackboxes

# Synthesis of the full-size design: script, output folder. SYNTH_THREADS and SYNTH_EFFORT
# in the environment override the script's 8 threads and medium effort.
SYNTH_TMPDIR ?= /tmp
SYNTH = TMPDIR=$(SYNTH_TMPDIR) $(GATESYN) $(TOOLS_DIR)/synth.tcl

# Equivalence of a netlist against the design
EQUIV = $(EQCHECK) --config

# Simulator command lines of the testbench and of the gate-level runs
include $(TOOLS_DIR)/sim.mk
include $(TOOLS_DIR)/gls.mk
