# Korea-D2D adapter, traffic manager and package link: lint, tests, elaboration check, formal
# proofs, protocol models, synthesis, layout and gate-level simulation

include tools/tools.mk
include tools/pnr.mk

TOP := kor_d2d_adapter
RTL_LIST := rtl/kor_d2d_adapter.f
CHECKER_LIST := rtl/kor_checkers.f
LINT_WAIVERS := rtl/kor_lint.vlt
PLINK_LINT_WAIVERS := $(LINT_WAIVERS) rtl/kor_plink_lint.vlt
TM_TOP := kor_tm
TM_RTL_LIST := rtl/kor_tm.f
TM_CHECKER_LIST := rtl/kor_tm_checkers.f
PLINK_TOP := kor_plink
PLINK_RTL_LIST := rtl/kor_plink.f
PLINK_CHECKER_LIST := rtl/kor_plink_checkers.f
BUILD_DIR ?= build

# Shipped builds and their parameter overrides
BUILDS := default spare_off ctrl_off
PARAMS_default :=
PARAMS_spare_off := SPARE_EN=0
PARAMS_ctrl_off := CTRL_EN=0

# Shipped builds of the package link
PLINK_BUILDS := plink plink_ctrl_off
PARAMS_plink :=
PARAMS_plink_ctrl_off := CTRL_EN=0

VERILATOR ?= verilator
SLANG ?= slang
JOBS ?= $(shell nproc)

# A make of our own takes JOBS jobs, or shares the job pool that a parent make passes down
JOBS_FLAG = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

.PHONY: all lint test elab formal model synth synth-units equiv pnr gls clean coverage mutants
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix synth-,$(BUILDS))
.PHONY: lint-tm elab-tm synth-tm equiv-adapter equiv-tm gls-adapter gls-tm pnr-adapter pnr-tm
.PHONY: $(addprefix lint-,$(PLINK_BUILDS)) $(addprefix elab-,$(PLINK_BUILDS))

all: lint test elab

LINT_TARGETS := $(addprefix lint-,$(BUILDS)) lint-tm $(addprefix lint-,$(PLINK_BUILDS))
ELAB_TARGETS := $(addprefix elab-,$(BUILDS)) elab-tm $(addprefix elab-,$(PLINK_BUILDS))

# The builds are independent, so lint and elab run them side by side. Every build is tried,
# each one's output is printed in one piece, and any failure fails the target.
lint:
	@$(MAKE) --no-print-directory -k -Otarget $(JOBS_FLAG) $(LINT_TARGETS)

# Lint each build twice: the design alone, and with the bound checkers as simulation reads it
$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(addprefix -G,$(PARAMS_$*)) \
		$(LINT_WAIVERS) -f $(RTL_LIST)
	$(VERILATOR) --lint-only -Wall --assert --top-module $(TOP) $(addprefix -G,$(PARAMS_$*)) \
		$(LINT_WAIVERS) -f $(RTL_LIST) -f $(CHECKER_LIST)
	$(SLANG) --quiet --top $(TOP) $(addprefix -G ,$(PARAMS_$*)) -f $(RTL_LIST) -f $(CHECKER_LIST)

lint-tm:
	$(VERILATOR) --lint-only -Wall --top-module $(TM_TOP) $(LINT_WAIVERS) -f $(TM_RTL_LIST)
	$(VERILATOR) --lint-only -Wall --assert --top-module $(TM_TOP) $(LINT_WAIVERS) \
		-f $(TM_RTL_LIST) -f $(TM_CHECKER_LIST)
	$(SLANG) --quiet --top $(TM_TOP) -f $(TM_RTL_LIST) -f $(TM_CHECKER_LIST)

$(addprefix lint-,$(PLINK_BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall --top-module $(PLINK_TOP) $(addprefix -G,$(PARAMS_$*)) \
		$(PLINK_LINT_WAIVERS) -f $(PLINK_RTL_LIST)
	$(VERILATOR) --lint-only -Wall --assert --top-module $(PLINK_TOP) $(addprefix -G,$(PARAMS_$*)) \
		$(PLINK_LINT_WAIVERS) -f $(PLINK_RTL_LIST) -f $(PLINK_CHECKER_LIST)
	$(SLANG) --quiet --top $(PLINK_TOP) $(addprefix -G ,$(PARAMS_$*)) -f $(PLINK_RTL_LIST) \
		-f $(PLINK_CHECKER_LIST)

test:
	$(MAKE) -C dv test

elab:
	@$(MAKE) --no-print-directory -k -Otarget $(JOBS_FLAG) $(ELAB_TARGETS)

$(addprefix elab-,$(BUILDS)): elab-%:
	$(ELAB) $(addprefix -G ,$(PARAMS_$*)) -f $(RTL_LIST)

elab-tm:
	$(ELAB_TM) -f $(TM_RTL_LIST)

$(addprefix elab-,$(PLINK_BUILDS)): elab-%:
	$(ELAB_PLINK) $(addprefix -G ,$(PARAMS_$*)) -f $(PLINK_RTL_LIST)

# Line and branch coverage of the RTL over the top-level runs of each block (COVERAGE_MIN in
# percent). The runs of the three blocks share one job pool, and each block's report and
# threshold check follow, one block after another.
COVERAGE_MIN ?= 90
COVERAGE_BLOCKS := adapter tm plink
COVERAGE_adapter := -f coverage.mk COVERAGE_MIN=$(COVERAGE_MIN) COV_BUILD=$(abspath $(BUILD_DIR))/coverage
COVERAGE_tm := -f tm_coverage.mk TM_COV_MIN=$(COVERAGE_MIN) \
	TM_COV_BUILD=$(abspath $(BUILD_DIR))/coverage-tm
COVERAGE_plink := -f plink_coverage.mk PLINK_COV_MIN=$(COVERAGE_MIN) \
	PLINK_COV_BUILD=$(abspath $(BUILD_DIR))/coverage-plink
COVERAGE_GOAL_adapter := coverage
COVERAGE_GOAL_tm := tm-coverage
COVERAGE_GOAL_plink := plink-coverage

.PHONY: $(addprefix coverage-pool-,$(COVERAGE_BLOCKS))

coverage:
	@$(MAKE) --no-print-directory -k $(JOBS_FLAG) $(addprefix coverage-pool-,$(COVERAGE_BLOCKS)); \
	status=$$?; \
	$(foreach block,$(COVERAGE_BLOCKS),$(MAKE) -C dv $(COVERAGE_$(block)) \
		$(COVERAGE_GOAL_$(block))-verdict || status=1;) \
	exit $$status

$(addprefix coverage-pool-,$(COVERAGE_BLOCKS)): coverage-pool-%:
	$(MAKE) -C dv $(COVERAGE_$*) $(COVERAGE_GOAL_$*)-pool

# One-line RTL faults of the mutant table, each run on its own copy of the design
mutants:
	python3 dv/mutants/run.py --build $(abspath $(BUILD_DIR))/mutants

formal:
	$(MAKE) -C formal BUILD_DIR=$(abspath $(BUILD_DIR))/formal

model:
	$(MAKE) -C model

# Synthesis of every build, each into its own folder. The default build also keeps what the
# equivalence check needs.
synth: $(addprefix synth-,$(BUILDS)) synth-tm

synth-default:
	$(SYNTH) $(BUILD_DIR)/synth $(SYNTH_STAGES)

synth-spare_off synth-ctrl_off: synth-%:
	$(SYNTH) $(BUILD_DIR)/synth-$* $(PARAMS_$*)

synth-tm:
	$(SYNTH) $(BUILD_DIR)/synth-tm $(SYNTH_TM) $(SYNTH_STAGES)

# Cells, flops and area by unit (units.rpt) of the adapter's default build and of the traffic
# manager
synth-units:
	$(SYNTH) $(BUILD_DIR)/synth-units $(SYNTH_UNITS)
	$(SYNTH) $(BUILD_DIR)/synth-units-tm $(SYNTH_UNITS) $(SYNTH_TM)

# Equivalence of netlists against the RTL, outside CI: the adapter's default build and the
# traffic manager. NETLIST and TM_NETLIST may name routed netlists.
NETLIST ?= $(BUILD_DIR)/synth/$(TOP).v
EQUIV_DIR ?= $(BUILD_DIR)/equiv/$(basename $(notdir $(NETLIST)))
TM_NETLIST ?= $(BUILD_DIR)/synth-tm/$(TM_TOP).v
TM_EQUIV_DIR ?= $(BUILD_DIR)/equiv/$(basename $(notdir $(TM_NETLIST)))

equiv: equiv-adapter equiv-tm

equiv-adapter: $(BUILD_DIR)/synth/reference.v
	$(EQUIV) $(NETLIST) $(BUILD_DIR)/synth $(EQUIV_DIR)

equiv-tm: $(BUILD_DIR)/synth-tm/reference.v
	$(EQUIV_TM) $(TM_NETLIST) $(BUILD_DIR)/synth-tm $(TM_EQUIV_DIR)

$(BUILD_DIR)/synth/reference.v:
	$(MAKE) synth-default

$(BUILD_DIR)/synth-tm/reference.v:
	$(MAKE) synth-tm

# Gate-level runs on the synthesized netlists of the adapter's default build and of the
# traffic manager (outside CI)
gls: gls-adapter gls-tm

gls-adapter: synth-default
	$(MAKE) -C dv -f gls.mk NETLIST=$(abspath $(BUILD_DIR))/synth/kor_d2d_adapter.v \
		GLS_BUILD=$(abspath $(BUILD_DIR))/gls

gls-tm: synth-tm
	$(MAKE) -C dv -f tm_gls.mk TM_NETLIST=$(abspath $(BUILD_DIR))/synth-tm/kor_tm.v \
		TM_GLS_BUILD=$(abspath $(BUILD_DIR))/gls-tm

# Layout of each synthesized netlist, and its routed netlist for the equivalence check
pnr: pnr-adapter pnr-tm

pnr-adapter: synth-default
	mkdir -p $(PNR_DIR)
	$(PNR_FLOW) $(PNR_TARGET)
	cp $(PNR_RESULTS)/6_final.v $(PNR_DIR)/$(TOP)_routed.v
	$(PNR_CHECK) $(PNR_DIR)

pnr-tm: synth-tm
	mkdir -p $(PNR_TM_DIR)
	$(PNR_TM_FLOW) $(PNR_TARGET)
	cp $(PNR_TM_RESULTS)/6_final.v $(PNR_TM_DIR)/$(TM_TOP)_routed.v
	$(PNR_CHECK) $(PNR_TM_DIR) $(TM_TOP)

clean:
	rm -rf $(BUILD_DIR)
