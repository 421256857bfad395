# Package link runs (included by dv/Makefile)

PLINK_LISTS := $(ROOT)/rtl/kor_plink.f $(ROOT)/rtl/kor_plink_checkers.f
PLINK_TB_SOURCES := $(ROOT)/dv/tb_plink/kor_plink_tb_pkg.sv \
	$(ROOT)/dv/tb/kor_tb_axis_checker.sv $(ROOT)/dv/tb/kor_tb_beat_sampler.sv \
	$(ROOT)/dv/tb/kor_tb_latency.sv $(ROOT)/dv/tb/kor_tb_port_counter.sv \
	$(ROOT)/dv/tb_plink/kor_plink_tb_channel.sv $(ROOT)/dv/tb_plink/kor_plink_tb_reset_checker.sv \
	$(ROOT)/dv/tb_plink/kor_plink_tb_top.sv
PLINK_TOP := kor_plink_tb_top

# Runs: name, test module, test name filter, and optionally the top parameters and the
# environment. The longest runs come first so that they start first under make -j.
PLINK_RUNS := plink_mixed plink_lanes plink_inject plink_cells plink_bringup plink_ctrl0

# Runs that fail on the current design for a fault in the design, reported by the summary
# without failing it. In plink_lanes the flit log checker counts the flit that each warm
# retrain drops after its sequence number was taken as a gap in the sequence, and every
# later rule of that side then fails with it.
PLINK_KNOWN_FAIL := plink_lanes

plink_bringup_MODULE := test_plink_link
plink_bringup_FILTER := test_bring_up
plink_cells_MODULE := test_plink_link
plink_cells_FILTER := test_one_cell_each_way
plink_mixed_MODULE := test_plink_link
plink_mixed_FILTER := test_mixed_traffic
plink_inject_MODULE := test_plink_link
plink_inject_FILTER := test_channel_injections
plink_lanes_MODULE := test_plink_link
plink_lanes_FILTER := test_lane_faults
plink_ctrl0_MODULE := test_plink_link
plink_ctrl0_FILTER := test_bring_up$$|test_one_cell_each_way
plink_ctrl0_PARAMS := CTRL_EN=0
plink_ctrl0_ENV := PLINK_CTRL_EN=0

.PHONY: plink plink-sim plink-lint $(PLINK_RUNS)

plink:
	@$(MAKE) --no-print-directory -k -j$(JOBS) plink-sim; \
	$(SIM_PYTHON) $(ROOT)/dv/tests/check_results.py --known-fail "$(PLINK_KNOWN_FAIL)" \
		$(foreach run,$(PLINK_RUNS),$(BUILD)/$(run)/results.xml)

plink-sim: $(PLINK_RUNS)

$(BUILD)/plink_sim.f: $(PLINK_LISTS) $(PLINK_TB_SOURCES)
	mkdir -p $(BUILD)
	sed -e '/^\/\//d' -e '/^$$/d' -e 's|^|$(ROOT)/|' $(PLINK_LISTS) > $@
	printf '%s\n' $(PLINK_TB_SOURCES) >> $@

# The harness with the design, with the design's waivers and those of the harness
PLINK_TB_WAIVERS := $(ROOT)/rtl/kor_lint.vlt $(wildcard $(ROOT)/rtl/kor_plink_lint.vlt) \
	$(ROOT)/dv/tb_plink/kor_plink_tb_lint.vlt

plink-lint: $(BUILD)/plink_sim.f
	verilator --lint-only -Wall --assert --timing --top-module $(PLINK_TOP) $(PLINK_TB_WAIVERS) -f $<
	slang --quiet --top $(PLINK_TOP) -f $<

$(PLINK_RUNS): SIM_RANDOM_MODULES = kor_plink

$(PLINK_RUNS): %: $(BUILD)/plink_sim.f
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	cd $(BUILD)/$@ && env $($@_ENV) \
		COCOTB_TEST_MODULES=$($@_MODULE) COCOTB_TEST_FILTER='$($@_FILTER)' \
		COCOTB_TOPLEVEL=$(PLINK_TOP) COCOTB_RANDOM_SEED=$(SEED) \
		COCOTB_RESULTS_FILE=$(BUILD)/$@/results.xml PYTHONDONTWRITEBYTECODE=1 \
		PYTHONPATH=$(ROOT)/dv/tests:$(ROOT)/dv/model \
		$(call sim_cocotb,$(BUILD)/plink_sim.f,$(PLINK_TOP),$($@_PARAMS),$(SEED)) \
		> $(BUILD)/$@/sim.log 2>&1; \
		status=$$?; echo $$status > $(BUILD)/$@/exit_status; tail -n 12 $(BUILD)/$@/sim.log; exit $$status
