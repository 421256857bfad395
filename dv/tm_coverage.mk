# Line and branch coverage of the traffic manager over its own top-level runs, under Verilator

TM_COV_MAKEFILE := $(abspath $(lastword $(MAKEFILE_LIST)))
include $(dir $(TM_COV_MAKEFILE))Makefile

.DEFAULT_GOAL := tm-coverage

TM_COV_BUILD ?= $(BUILD)/tm_coverage
TM_COV_TIMEOUT ?= 1800
TM_COV_MIN ?= 90
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage

COCOTB_LIBS := $(shell cocotb-config --lib-dir 2>/dev/null)
COCOTB_MAIN := $(shell cocotb-config --share 2>/dev/null)/lib/verilator/verilator.cpp
TM_COV_GPI_USERS := $(shell cocotb-config --libpython 2>/dev/null);$(shell $(SIM_PYTHON) -m cocotb_tools.config --pygpi-entry-point 2>/dev/null)

TM_COV_LISTS := $(ROOT)/rtl/kor_tm.f $(ROOT)/rtl/kor_tm_checkers.f
TM_COV_HARNESS := $(ROOT)/dv/tb_tm/kor_tm_tb_top.sv $(ROOT)/dv/tb_tm/kor_tm_tb_cover.sv
TM_COV_SOURCES := $(addprefix $(ROOT)/,$(shell sed -e '/^\/\//d' -e '/^$$/d' $(TM_COV_LISTS))) \
	$(TM_COV_HARNESS)

# One model of the default build. The pair run needs the adapters beside the manager, so it
# stays on the simulator, as do runs with other parameters. Known failures are left out, as
# the test target reports them without failing.
TM_COV_RUNS ?= $(foreach run,$(filter-out tm_pair $(KNOWN_FAIL),$(TM_RUNS)),$(if $($(run)_PARAMS),,$(run)))

# Assertions on and every flop and memory bit drawn from the seed, as in the simulator runs.
# The cp_ cover properties are counted as user coverage. Verilator reports a vector whose bits
# read one another as a loop of the whole signal (UNOPTFLAT, a speed warning), so that warning is
# not fatal here.
TM_COV_FLAGS := --timing --assert --coverage-line --coverage-user --x-initial unique --x-assign unique \
	--timescale 1ns/1ps --vpi --public-flat-rw --prefix Vtop -Wno-UNOPTFLAT $(ROOT)/rtl/kor_lint.vlt
TM_COV_PLUSARGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)

tm_cov_tests = $(shell awk '/^@cocotb\.test/ { test = 1; next } test && /^async def / \
	{ sub(/[^A-Za-z0-9_ ].*/, ""); print $$3; test = 0 }' $(ROOT)/dv/tests/$($(1)_MODULE).py \
	| grep -E '$($(1)_FILTER)')
tm_cov_run = $(firstword $(subst ., ,$(1)))
tm_cov_test = $(lastword $(subst ., ,$(1)))

$(foreach run,$(TM_COV_RUNS),$(eval TM_COV_TESTS_$(run) := $(call tm_cov_tests,$(run))))
$(foreach run,$(TM_COV_RUNS),$(if $(TM_COV_TESTS_$(run)),,$(error run $(run) selects no test)))

TM_COV_MODEL := $(TM_COV_BUILD)/model/kor_tm_tb_top
TM_COV_DATS := $(foreach run,$(TM_COV_RUNS),$(foreach test,$(TM_COV_TESTS_$(run)),\
	$(TM_COV_BUILD)/runs/$(run).$(test)/coverage.dat))

.PHONY: tm-coverage tm-coverage-pool tm-coverage-verdict tm-coverage-model tm-coverage-runs

# Every test is attempted and the passing ones are merged. The figures are those of the
# manager's own files, and the cover points are checked against the manager's own list. The
# report's verdict then stands for the cover points alone, because it gets no minimum and the
# manager has no waivers.
tm-coverage:
	@$(MAKE) --no-print-directory -f $(TM_COV_MAKEFILE) tm-coverage-pool
	@$(MAKE) --no-print-directory -f $(TM_COV_MAKEFILE) tm-coverage-verdict

# The pool does the runs and the report, with the report's output in console.txt and its exit
# status in verdict, so that the top makefile can pool the runs of every block and still print
# each block's report in one piece.
tm-coverage-pool:
	rm -rf $(TM_COV_BUILD)/runs $(TM_COV_BUILD)/merged.dat $(TM_COV_BUILD)/report.txt \
		$(TM_COV_BUILD)/points.txt $(TM_COV_BUILD)/console.txt $(TM_COV_BUILD)/verdict
	@mkdir -p $(TM_COV_BUILD)
	@$(MAKE) --no-print-directory -f $(TM_COV_MAKEFILE) -k $(JOBS_FLAG) tm-coverage-runs; runs=$$?; \
	( \
	$(SIM_PYTHON) $(ROOT)/dv/tests/check_results.py \
		$(patsubst %/coverage.dat,%/results.xml,$(TM_COV_DATS)); checked=$$?; \
	dats=$$(ls $(TM_COV_DATS) 2>/dev/null); \
	[ -n "$$dats" ] && $(VERILATOR_COVERAGE) --write $(TM_COV_BUILD)/merged.dat $$dats; \
	$(SIM_PYTHON) $(ROOT)/dv/coverage_report.py --root $(ROOT) --minimum 0 \
		--waivers $(ROOT)/dv/tm_coverage_waivers.txt --cover-points $(ROOT)/dv/tm_cover_points.txt \
		--output $(TM_COV_BUILD)/report.txt $(TM_COV_BUILD)/merged.dat > $(TM_COV_BUILD)/points.txt; \
	pointed=$$?; sed -n '/^Cover point/,/^cover points:/p' $(TM_COV_BUILD)/points.txt; \
	grep '^coverage: ' $(TM_COV_BUILD)/points.txt; \
	awk -v minimum=$(TM_COV_MIN) '$$1 ~ /^rtl\/kor_tm/ { print; split($$3, l, "/"); \
		split($$5, b, "/"); lh += l[1]; lt += l[2]; bh += b[1]; bt += b[2] } \
		END { if (!lt || !bt) { print "kor_tm: no coverage rows found"; exit 1 } \
		printf "kor_tm: lines %.1f%% %d/%d, branches %.1f%% %d/%d\n", \
		100 * lh / lt, lh, lt, 100 * bh / bt, bh, bt; \
		if (100 * lh / lt < minimum || 100 * bh / bt < minimum) { \
		printf "kor_tm: below %d%%\n", minimum; exit 1 } }' $(TM_COV_BUILD)/report.txt \
		> $(TM_COV_BUILD)/summary.txt; covered=$$?; cat $(TM_COV_BUILD)/summary.txt; \
	if [ $$runs -ne 0 ] || [ $$checked -ne 0 ]; then \
		echo "tm-coverage: FAILED because some runs failed, and only the passing ones were merged"; \
		exit 1; \
	fi; \
	[ $$covered -eq 0 ] && [ $$pointed -eq 0 ] \
	) > $(TM_COV_BUILD)/console.txt 2>&1; \
	echo $$? > $(TM_COV_BUILD)/verdict

tm-coverage-verdict:
	@cat $(TM_COV_BUILD)/console.txt
	@test "$$(cat $(TM_COV_BUILD)/verdict 2>/dev/null)" = 0

tm-coverage-model: $(TM_COV_MODEL)

tm-coverage-runs: $(TM_COV_DATS)

$(TM_COV_BUILD)/sim.f: $(TM_COV_LISTS) $(TM_COV_HARNESS)
	mkdir -p $(@D)
	sed -e '/^\/\//d' -e '/^$$/d' -e 's|^|$(ROOT)/|' $(TM_COV_LISTS) > $@
	printf '%s\n' $(TM_COV_HARNESS) >> $@

$(TM_COV_MODEL): $(TM_COV_BUILD)/sim.f $(TM_COV_SOURCES) $(TM_COV_MAKEFILE)
	rm -rf $(@D) && mkdir -p $(@D)
	$(VERILATOR) -cc --exe -Mdir $(@D) --top-module kor_tm_tb_top -o kor_tm_tb_top \
		$(TM_COV_FLAGS) -LDFLAGS "-Wl,-rpath,$(COCOTB_LIBS) -L$(COCOTB_LIBS) -lcocotbvpi_verilator" \
		$(COCOTB_MAIN) -f $< > $(@D)/verilator.log 2>&1 || { tail -n 20 $(@D)/verilator.log; exit 1; }
	$(MAKE) --no-print-directory -s $(JOBS_FLAG) -C $(@D) -f Vtop.mk > $(@D)/compile.log 2>&1 || \
		{ tail -n 20 $(@D)/compile.log; exit 1; }

# One process per test, and a test's coverage is kept only when it passed
.SECONDEXPANSION:
$(TM_COV_DATS): $(TM_COV_BUILD)/runs/%/coverage.dat: $(TM_COV_MODEL)
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd $(@D) && env $($(call tm_cov_run,$*)_ENV) \
		COCOTB_TEST_MODULES=$($(call tm_cov_run,$*)_MODULE) \
		COCOTB_TEST_FILTER='\.$(call tm_cov_test,$*)$$' \
		COCOTB_TOPLEVEL=kor_tm_tb_top TOPLEVEL_LANG=verilog COCOTB_RANDOM_SEED=$(SEED) \
		COCOTB_RESULTS_FILE=$(@D)/results.xml COCOTB_TRUST_INERTIAL_WRITES=1 \
		PYTHONDONTWRITEBYTECODE=1 PYTHONPATH=$(ROOT)/dv/tests:$(ROOT)/dv/model \
		PYGPI_PYTHON_BIN=$(SIM_PYTHON) GPI_USERS="$(TM_COV_GPI_USERS)" \
		timeout $(TM_COV_TIMEOUT) $< $(TM_COV_PLUSARGS) +verilator+coverage+file+$(@D)/test.dat \
		> $(@D)/sim.log 2>&1; \
		echo $$? > $(@D)/exit_status
	@$(SIM_PYTHON) $(ROOT)/dv/tests/check_results.py $(@D)/results.xml > $(@D)/verdict.txt || \
		{ echo "$* failed, see $(@D)/sim.log"; exit 1; }
	@mv $(@D)/test.dat $@
	@echo "$* passed"
