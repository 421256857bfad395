# Line and branch coverage of the package link over its own top-level runs, under Verilator

PLINK_COV_MAKEFILE := $(abspath $(lastword $(MAKEFILE_LIST)))
include $(dir $(PLINK_COV_MAKEFILE))Makefile

.DEFAULT_GOAL := plink-coverage

PLINK_COV_BUILD ?= $(BUILD)/plink_coverage
PLINK_COV_TIMEOUT ?= 1800
PLINK_COV_MIN ?= 90
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage

COCOTB_LIBS := $(shell cocotb-config --lib-dir 2>/dev/null)
COCOTB_MAIN := $(shell cocotb-config --share 2>/dev/null)/lib/verilator/verilator.cpp
PLINK_COV_GPI_USERS := $(shell cocotb-config --libpython 2>/dev/null);$(shell $(SIM_PYTHON) -m cocotb_tools.config --pygpi-entry-point 2>/dev/null)

PLINK_COV_SOURCES := $(addprefix $(ROOT)/,$(shell sed -e '/^\/\//d' -e '/^$$/d' $(PLINK_LISTS))) \
	$(PLINK_TB_SOURCES)
PLINK_COV_WAIVERS := $(ROOT)/dv/plink_coverage_waivers.txt

# One model of the default build. Runs with other parameters or another top stay on the
# simulator, and the known failures are left out, as the test target reports them without
# failing. The fairness runs also stay on the simulator: with them the step took ten minutes
# on 8 cores, they spend 40% of its CPU time, and they reach no line or branch that the other
# runs miss.
PLINK_COV_SKIP ?= plink_fair plink_fairloss
PLINK_COV_RUNS ?= $(foreach run,$(filter-out $(PLINK_KNOWN_FAIL) $(PLINK_COV_SKIP),$(PLINK_RUNS)),\
	$(if $($(run)_PARAMS)$($(run)_TOP),,$(run)))

# Assertions on and every flop and memory bit drawn from the seed, as in the simulator runs
PLINK_COV_FLAGS := --timing --assert --coverage-line --coverage-user --x-initial unique \
	--x-assign unique --timescale 1ns/1ps --vpi --public-flat-rw --prefix Vtop -Wno-UNOPTFLAT \
	$(PLINK_TB_WAIVERS)
PLINK_COV_PLUSARGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)

# A run may name several test modules, separated by commas
comma := ,
plink_cov_modules = $(patsubst %,$(ROOT)/dv/tests/%.py,$(subst $(comma), ,$($(1)_MODULE)))
plink_cov_tests = $(shell awk '/^@cocotb\.test/ { test = 1; next } test && /^async def / \
	{ sub(/[^A-Za-z0-9_ ].*/, ""); print $$3; test = 0 }' $(call plink_cov_modules,$(1)) \
	| grep -E '$($(1)_FILTER)')
plink_cov_run = $(firstword $(subst ., ,$(1)))
plink_cov_test = $(lastword $(subst ., ,$(1)))

$(foreach run,$(PLINK_COV_RUNS),$(eval PLINK_COV_TESTS_$(run) := $(call plink_cov_tests,$(run))))
$(foreach run,$(PLINK_COV_RUNS),$(if $(PLINK_COV_TESTS_$(run)),,$(error run $(run) selects no test)))

PLINK_COV_MODEL := $(PLINK_COV_BUILD)/model/$(PLINK_TOP)

# The register configuration test takes about four and a half minutes of CPU time under
# Verilator, and no other test takes one, so its run starts first under make -j
PLINK_COV_LONG ?= plink_regs
PLINK_COV_ORDER := $(filter $(PLINK_COV_LONG),$(PLINK_COV_RUNS)) \
	$(filter-out $(PLINK_COV_LONG),$(PLINK_COV_RUNS))

PLINK_COV_DATS := $(foreach run,$(PLINK_COV_ORDER),$(foreach test,$(PLINK_COV_TESTS_$(run)),\
	$(PLINK_COV_BUILD)/runs/$(run).$(test)/coverage.dat))

.PHONY: plink-coverage plink-coverage-pool plink-coverage-verdict plink-coverage-model plink-coverage-runs

# Every test is attempted and the passing ones are merged. The figures are those of the
# package link's own files. The report runs without a cover point list, so its own verdict is
# not used, only its table and any complaint about the waivers.
plink-coverage:
	@$(MAKE) --no-print-directory -f $(PLINK_COV_MAKEFILE) plink-coverage-pool
	@$(MAKE) --no-print-directory -f $(PLINK_COV_MAKEFILE) plink-coverage-verdict

# The pool does the runs and the report, with the report's output in console.txt and its exit
# status in verdict, so that the top makefile can pool the runs of every block and still print
# each block's report in one piece.
plink-coverage-pool:
	rm -rf $(PLINK_COV_BUILD)/runs $(PLINK_COV_BUILD)/merged.dat $(PLINK_COV_BUILD)/annotated \
		$(PLINK_COV_BUILD)/report.txt $(PLINK_COV_BUILD)/full.txt $(PLINK_COV_BUILD)/summary.txt \
		$(PLINK_COV_BUILD)/console.txt $(PLINK_COV_BUILD)/verdict
	@mkdir -p $(PLINK_COV_BUILD)
	@$(MAKE) --no-print-directory -f $(PLINK_COV_MAKEFILE) -k $(JOBS_FLAG) plink-coverage-runs; \
	runs=$$?; \
	( \
	$(SIM_PYTHON) $(ROOT)/dv/tests/check_results.py \
		$(patsubst %/coverage.dat,%/results.xml,$(PLINK_COV_DATS)); checked=$$?; \
	dats=$$(ls $(PLINK_COV_DATS) 2>/dev/null); \
	if [ -n "$$dats" ]; then \
		$(VERILATOR_COVERAGE) --write $(PLINK_COV_BUILD)/merged.dat $$dats && \
		$(VERILATOR_COVERAGE) --annotate $(PLINK_COV_BUILD)/annotated \
			$(PLINK_COV_BUILD)/merged.dat > /dev/null; \
	fi; \
	$(SIM_PYTHON) $(ROOT)/dv/coverage_report.py --root $(ROOT) --minimum 0 \
		--waivers $(PLINK_COV_WAIVERS) --cover-points /dev/null \
		--output $(PLINK_COV_BUILD)/report.txt $(PLINK_COV_BUILD)/merged.dat \
		> $(PLINK_COV_BUILD)/full.txt; \
	grep -E '^coverage: (FAIL|$(notdir $(PLINK_COV_WAIVERS)))' $(PLINK_COV_BUILD)/full.txt; \
	waived=$$?; \
	awk -v minimum=$(PLINK_COV_MIN) '$$1 ~ /^rtl\/kor_plink/ && NF >= 6 { print; split($$3, l, "/"); \
		split($$5, b, "/"); lh += l[1]; lt += l[2]; bh += b[1]; bt += b[2] } \
		END { if (!lt || !bt) { print "kor_plink: no coverage rows found"; exit 1 } \
		printf "kor_plink: lines %.1f%% %d/%d, branches %.1f%% %d/%d\n", \
		100 * lh / lt, lh, lt, 100 * bh / bt, bh, bt; \
		if (100 * lh / lt < minimum || 100 * bh / bt < minimum) { \
		printf "kor_plink: below %d%%, see %s\n", minimum, FILENAME; exit 1 } }' \
		$(PLINK_COV_BUILD)/report.txt > $(PLINK_COV_BUILD)/summary.txt; covered=$$?; \
	cat $(PLINK_COV_BUILD)/summary.txt; \
	if [ $$runs -ne 0 ] || [ $$checked -ne 0 ]; then \
		echo "plink-coverage: FAILED because some runs failed, and only the passing ones were merged"; \
		exit 1; \
	fi; \
	[ $$covered -eq 0 ] && [ $$waived -ne 0 ] \
	) > $(PLINK_COV_BUILD)/console.txt 2>&1; \
	echo $$? > $(PLINK_COV_BUILD)/verdict

plink-coverage-verdict:
	@cat $(PLINK_COV_BUILD)/console.txt
	@test "$$(cat $(PLINK_COV_BUILD)/verdict 2>/dev/null)" = 0

plink-coverage-model: $(PLINK_COV_MODEL)

plink-coverage-runs: $(PLINK_COV_DATS)

$(PLINK_COV_BUILD)/sim.f: $(PLINK_LISTS) $(PLINK_TB_SOURCES)
	mkdir -p $(@D)
	sed -e '/^\/\//d' -e '/^$$/d' -e 's|^|$(ROOT)/|' $(PLINK_LISTS) > $@
	printf '%s\n' $(PLINK_TB_SOURCES) >> $@

$(PLINK_COV_MODEL): $(PLINK_COV_BUILD)/sim.f $(PLINK_COV_SOURCES) $(PLINK_COV_MAKEFILE)
	rm -rf $(@D) && mkdir -p $(@D)
	$(VERILATOR) -cc --exe -Mdir $(@D) --top-module $(PLINK_TOP) -o $(PLINK_TOP) \
		$(PLINK_COV_FLAGS) -LDFLAGS "-Wl,-rpath,$(COCOTB_LIBS) -L$(COCOTB_LIBS) -lcocotbvpi_verilator" \
		$(COCOTB_MAIN) -f $< > $(@D)/verilator.log 2>&1 || { tail -n 20 $(@D)/verilator.log; exit 1; }
	$(MAKE) --no-print-directory -s $(JOBS_FLAG) -C $(@D) -f Vtop.mk > $(@D)/compile.log 2>&1 || \
		{ tail -n 20 $(@D)/compile.log; exit 1; }

# One process per test, and a test's coverage is kept only when it passed
$(PLINK_COV_DATS): $(PLINK_COV_BUILD)/runs/%/coverage.dat: $(PLINK_COV_MODEL)
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd $(@D) && env $($(call plink_cov_run,$*)_ENV) \
		COCOTB_TEST_MODULES=$($(call plink_cov_run,$*)_MODULE) \
		COCOTB_TEST_FILTER='\.$(call plink_cov_test,$*)$$' \
		COCOTB_TOPLEVEL=$(PLINK_TOP) TOPLEVEL_LANG=verilog COCOTB_RANDOM_SEED=$(SEED) \
		COCOTB_RESULTS_FILE=$(@D)/results.xml COCOTB_TRUST_INERTIAL_WRITES=1 \
		PYTHONDONTWRITEBYTECODE=1 PYTHONPATH=$(ROOT)/dv/tests:$(ROOT)/dv/model \
		PYGPI_PYTHON_BIN=$(SIM_PYTHON) GPI_USERS="$(PLINK_COV_GPI_USERS)" \
		timeout $(PLINK_COV_TIMEOUT) $< $(PLINK_COV_PLUSARGS) +verilator+coverage+file+$(@D)/test.dat \
		> $(@D)/sim.log 2>&1; \
		echo $$? > $(@D)/exit_status
	@$(SIM_PYTHON) $(ROOT)/dv/tests/check_results.py $(@D)/results.xml > $(@D)/verdict.txt || \
		{ echo "$* failed, see $(@D)/sim.log"; exit 1; }
	@mv $(@D)/test.dat $@
	@echo "$* passed"
