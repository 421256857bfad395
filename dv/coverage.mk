# Line and branch coverage of the RTL over the top-level runs, under Verilator

COV_MAKEFILE := $(abspath $(lastword $(MAKEFILE_LIST)))
include $(dir $(COV_MAKEFILE))Makefile

.DEFAULT_GOAL := coverage

COV_BUILD ?= $(ROOT)/build/coverage
COVERAGE_MIN ?= 90
COV_TIMEOUT ?= 1200
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage

COCOTB_LIBS := $(shell cocotb-config --lib-dir 2>/dev/null)
COCOTB_MAIN := $(shell cocotb-config --share 2>/dev/null)/lib/verilator/verilator.cpp
COV_GPI_USERS := $(shell cocotb-config --libpython 2>/dev/null);$(shell $(SIM_PYTHON) -m cocotb_tools.config --pygpi-entry-point 2>/dev/null)

COV_SOURCES := $(addprefix $(ROOT)/,$(shell sed -e '/^\/\//d' -e '/^$$/d' $(RTL_LISTS))) $(TB_SOURCES)

# Same checks and random start state as the simulator runs: assertions on, every flop and
# memory bit drawn from the seed. The cp_ cover properties are counted as user coverage.
COV_VERILATOR_FLAGS := --timing --assert --coverage-line --coverage-user --x-initial unique \
	--x-assign unique --timescale 1ns/1ps --vpi --public-flat-rw --prefix Vtop
COV_PLUSARGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)

# One model per parameter set, one simulation per test
empty :=
space := $(empty) $(empty)
cov_config = $(if $($(1)_PARAMS),$(subst $(space),_,$(subst =,-,$($(1)_PARAMS))),default)
cov_tests = $(shell awk '/^@cocotb\.test/ { test = 1; next } test && /^async def / \
	{ sub(/[^A-Za-z0-9_ ].*/, ""); print $$3; test = 0 }' $(ROOT)/dv/tests/$($(1)_MODULE).py \
	| grep -E '$($(1)_FILTER)')
cov_run = $(firstword $(subst ., ,$(1)))
cov_test = $(lastword $(subst ., ,$(1)))

# Every run of the test target by default, less the known failures, which the test target
# reports without failing
COV_RUNS ?= $(filter-out $(KNOWN_FAIL),$(RUNS))

$(foreach run,$(COV_RUNS),$(eval COV_TESTS_$(run) := $(call cov_tests,$(run))))
$(foreach run,$(COV_RUNS),$(if $(COV_TESTS_$(run)),,$(error run $(run) selects no test)))
$(foreach run,$(COV_RUNS),$(eval COV_PARAMS_$(call cov_config,$(run)) := $($(run)_PARAMS)))

COV_CONFIGS := $(sort $(foreach run,$(COV_RUNS),$(call cov_config,$(run))))
COV_MODELS := $(foreach config,$(COV_CONFIGS),$(COV_BUILD)/models/$(config)/kor_tb_top)
COV_DATS := $(foreach run,$(COV_RUNS),$(foreach test,$(COV_TESTS_$(run)),$(COV_BUILD)/runs/$(run).$(test)/coverage.dat))

.PHONY: coverage coverage-pool coverage-verdict coverage-models coverage-runs

# Every run is attempted, the passing ones are merged and reported, and any failure fails the target
coverage:
	@$(MAKE) --no-print-directory -f $(COV_MAKEFILE) coverage-pool
	@$(MAKE) --no-print-directory -f $(COV_MAKEFILE) coverage-verdict

# The pool does the runs and the report, with the report's output in console.txt and its exit
# status in verdict, so that the top makefile can pool the runs of every block and still print
# each block's report in one piece.
coverage-pool:
	rm -rf $(COV_BUILD)/runs $(COV_BUILD)/merged.dat $(COV_BUILD)/annotated $(COV_BUILD)/report.txt \
		$(COV_BUILD)/console.txt $(COV_BUILD)/verdict
	@mkdir -p $(COV_BUILD)
	@$(MAKE) --no-print-directory -f $(COV_MAKEFILE) -k $(JOBS_FLAG) coverage-runs; runs=$$?; \
	( \
	$(SIM_PYTHON) $(ROOT)/dv/tests/check_results.py $(patsubst %/coverage.dat,%/results.xml,$(COV_DATS)); \
	checked=$$?; \
	dats=$$(ls $(COV_DATS) 2>/dev/null); \
	if [ -n "$$dats" ]; then \
		$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $$dats && \
		$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat > /dev/null; \
	fi; \
	$(SIM_PYTHON) $(ROOT)/dv/coverage_report.py --root $(ROOT) --minimum $(COVERAGE_MIN) \
		--waivers $(ROOT)/dv/coverage_waivers.txt \
		--cover-points $(ROOT)/dv/cover_points.txt --output $(COV_BUILD)/report.txt $(COV_BUILD)/merged.dat; \
	report=$$?; \
	if [ $$runs -ne 0 ] || [ $$checked -ne 0 ]; then \
		echo "coverage: FAILED because some runs failed, and only the passing ones were merged"; exit 1; \
	fi; \
	exit $$report \
	) > $(COV_BUILD)/console.txt 2>&1; \
	echo $$? > $(COV_BUILD)/verdict

coverage-verdict:
	@cat $(COV_BUILD)/console.txt
	@test "$$(cat $(COV_BUILD)/verdict 2>/dev/null)" = 0

coverage-models: $(COV_MODELS)

coverage-runs: $(COV_DATS)

$(COV_BUILD)/sim.f: $(RTL_LISTS) $(TB_SOURCES)
	mkdir -p $(@D)
	sed -e '/^\/\//d' -e '/^$$/d' -e 's|^|$(ROOT)/|' $(RTL_LISTS) > $@
	printf '%s\n' $(TB_SOURCES) >> $@

$(COV_BUILD)/models/%/kor_tb_top: $(COV_BUILD)/sim.f $(COV_SOURCES) $(COV_MAKEFILE)
	rm -rf $(@D) && mkdir -p $(@D)
	$(VERILATOR) -cc --exe -Mdir $(@D) --top-module kor_tb_top -o kor_tb_top $(COV_VERILATOR_FLAGS) \
		$(foreach parameter,$(COV_PARAMS_$*),-G$(parameter)) \
		-LDFLAGS "-Wl,-rpath,$(COCOTB_LIBS) -L$(COCOTB_LIBS) -lcocotbvpi_verilator" \
		$(COCOTB_MAIN) -f $< > $(@D)/verilator.log 2>&1 || { tail -n 20 $(@D)/verilator.log; exit 1; }
	$(MAKE) --no-print-directory -s $(JOBS_FLAG) -C $(@D) -f Vtop.mk > $(@D)/compile.log 2>&1 || \
		{ tail -n 20 $(@D)/compile.log; exit 1; }

# A test's coverage file is kept only when the test passed and the simulator exited cleanly.
# Each test gets its own process because a test that ends mid-transfer leaves the bus
# signals where the next test in the same process would start.
.SECONDEXPANSION:
$(COV_DATS): $(COV_BUILD)/runs/%/coverage.dat: $$(COV_BUILD)/models/$$(call cov_config,$$(call cov_run,$$*))/kor_tb_top
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd $(@D) && env $($(call cov_run,$*)_ENV) \
		COCOTB_TEST_MODULES=$($(call cov_run,$*)_MODULE) COCOTB_TEST_FILTER='\.$(call cov_test,$*)$$' \
		COCOTB_TOPLEVEL=kor_tb_top TOPLEVEL_LANG=verilog COCOTB_RANDOM_SEED=$(SEED) \
		COCOTB_RESULTS_FILE=$(@D)/results.xml COCOTB_TRUST_INERTIAL_WRITES=1 \
		PYTHONDONTWRITEBYTECODE=1 PYTHONPATH=$(ROOT)/dv/tests:$(ROOT)/dv/model \
		PYGPI_PYTHON_BIN=$(SIM_PYTHON) GPI_USERS="$(COV_GPI_USERS)" \
		timeout $(COV_TIMEOUT) $< $(COV_PLUSARGS) +verilator+coverage+file+$(@D)/test.dat \
		> $(@D)/sim.log 2>&1; \
		echo $$? > $(@D)/exit_status
	@$(SIM_PYTHON) $(ROOT)/dv/tests/check_results.py $(@D)/results.xml > $(@D)/verdict.txt || \
		{ echo "$* failed, see $(@D)/sim.log"; exit 1; }
	@mv $(@D)/test.dat $@
	@echo "$* passed"
