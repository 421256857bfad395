# Simulator commands for the cocotb testbench (included by dv/Makefile)

POPPY ?= poppy
SIM_PYTHON ?= $(shell command -v python3)
SIM_VPI := $(shell cocotb-config --lib-name-path vpi icarus 2>/dev/null)
SIM_GPI_USERS := $(shell cocotb-config --libpython 2>/dev/null);$(shell $(SIM_PYTHON) -m cocotb_tools.config --pygpi-entry-point 2>/dev/null)

# Every run starts the flops of the design modules in SIM_RANDOM_MODULES from a random
# two-state value drawn from the seed.
SIM_RANDOM_MODULES ?= kor_d2d_adapter
SIM_RANDOM_INIT = --two-state=random:$(1) $(foreach module,$(SIM_RANDOM_MODULES),--two-state-module $(module))

# A broken design can fail a bound assertion in every cycle, so the run ends at the
# SIM_ERROR_LIMIT-th error rather than writing a log of gigabytes.
SIM_ERROR_LIMIT ?= 100

# $(call sim_cocotb,file list,top,parameters,seed)
sim_cocotb = PYGPI_PYTHON_BIN=$(SIM_PYTHON) GPI_USERS="$(SIM_GPI_USERS)" \
	$(POPPY) sim --timescale 1ns/1ps -vpi $(SIM_VPI) --seed $(4) $(call SIM_RANDOM_INIT,$(4)) \
	--stop-after-errors $(SIM_ERROR_LIMIT) \
	-f $(1) --top $(2) $(foreach parameter,$(3),-G $(parameter))

# Self-checking SystemVerilog testbench of one unit: $(call sim_unit,file list,top,seed)
sim_unit = $(POPPY) sim --timescale 1ns/1ps --seed $(3) -f $(1) --top $(2)
