# Synthesis, layout, simulation and equivalence commands for the project makefiles

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(TOOLS_DIR)/..)

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

# Port views of the ASAP7 macros, read as trusted black boxes
MACRO_VIEWS := $(sort $(wildcard $(REPO_DIR)/syn/macros/*.sv))

# Elaboration check: latches, loops, undriven and multiply driven nets, of the adapter (ELAB),
# the traffic manager (ELAB_TM) or the package link (ELAB_PLINK). The caller adds parameter
# overrides (-G NAME=VALUE) and the file list.
elab = $(GATESYN) lint --top $(1) --rules chip --no-latches \
	$(foreach view,$(MACRO_VIEWS),--ours $(view)) --empty-blackboxes
ELAB = $(call elab,kor_d2d_adapter)
ELAB_TM = $(call elab,kor_tm)
ELAB_PLINK = $(call elab,kor_plink)

# Synthesis of the full-size design: script, output folder, overrides. SYNTH_THREADS and
# SYNTH_EFFORT in the environment override the script's 8 threads and medium effort.
# SYNTH_STAGES adds the inner stages and the reference for equivalence, SYNTH_UNITS the
# report by unit, SYNTH_TM takes the traffic manager instead of the adapter.
SYNTH_TMPDIR ?= /tmp
SYNTH = TMPDIR=$(SYNTH_TMPDIR) $(GATESYN) $(TOOLS_DIR)/synth.tcl
SYNTH_STAGES := -stages
SYNTH_UNITS := -units
SYNTH_TM := -top kor_tm

# Equivalence of a netlist against the design: netlist, synthesis folder with the reference
# and stages, run folder. EQUIV_BUDGET_S and EQUIV_THREADS set the wall-clock budget (3000 s)
# and the threads (2). EQUIV_TM checks the traffic manager, with a budget of its own
# (EQUIV_TM_BUDGET_S, 4500 s).
EQUIV = EQCHECK=$(EQCHECK) $(TOOLS_DIR)/equiv.sh
EQUIV_TM_BUDGET_S ?= 4500
EQUIV_TM = EQUIV_TOP=kor_tm EQUIV_BUDGET_S=$(EQUIV_TM_BUDGET_S) $(EQUIV)

# Simulator command lines of the testbench and of the gate-level runs
include $(TOOLS_DIR)/sim.mk
include $(TOOLS_DIR)/gls.mk
