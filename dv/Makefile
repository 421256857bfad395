# Top-level testbench: `make -C dv test` runs the model self-test and every simulation run

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
BUILD ?= $(ROOT)/build/dv
SEED ?= 1
JOBS ?= $(shell nproc)

# A make of our own takes JOBS jobs, or shares the job pool that a parent make passes down
JOBS_FLAG = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

include $(ROOT)/tools/sim.mk

TB_SOURCES := $(wildcard $(ROOT)/dv/tb/*.sv)
RTL_LISTS := $(ROOT)/rtl/kor_d2d_adapter.f $(ROOT)/rtl/kor_checkers.f

# Runs: name, test module, test name filter, top parameters, environment. The longest runs
# come first so that they start first under make -j.
RUNS := fair11 fair31 fair14 fair72 fair255 resetfair fairness countdownlong countdown countdown2 models rewind review5 roundtrip \
	switchlead switchflit reset repair flips \
	util65 halfwidth repair2 twolanes review6 review2 review3 utilrand halfrandom starved review4 \
	naks decidedmask retrain tsepoch reset2 repairtime review1 ctrllength regcollide regirq linkdown errors latency \
	credits bringup traffic first regs spare0event spare0 ctrl0 halfclean resetctrl mapack idlegaps \
	ctrlrate latemap newreq countmismatch crediterror statuswrite ctrlcredit

# Runs that fail on the current design for a fault in the design, reported by the summary
# without failing it
KNOWN_FAIL :=

bringup_MODULE := test_link
bringup_FILTER := test_bring_up|test_wire_format
traffic_MODULE := test_link
traffic_FILTER := test_all_ports|test_one_cell
first_MODULE := test_link
first_FILTER := test_first_cycle
util65_MODULE := test_link
util65_FILTER := test_utilization_65
utilrand_MODULE := test_link
utilrand_FILTER := test_utilization_random
roundtrip_MODULE := test_link
roundtrip_FILTER := test_round_trip
latency_MODULE := test_link
latency_FILTER := test_control_latency
ctrlrate_MODULE := test_link
ctrlrate_FILTER := test_control_port_alone
errors_MODULE := test_errors
repair_MODULE := test_repair
repair_FILTER := test_spare_repair|test_reversal_with|test_repairs_in_both|test_dead_lanes_in_both
repair2_MODULE := test_repair
repair2_FILTER := test_marginal|test_lane_without_lock|test_burst_on_switch
twolanes_MODULE := test_repair
twolanes_FILTER := test_two_lanes_cross
halfwidth_MODULE := test_repair
halfwidth_FILTER := test_third_lane_waits|test_late_width|test_third_lane_on_record
credits_MODULE := test_repair
credits_FILTER := test_stalled_class
mapack_MODULE := test_repair
mapack_FILTER := test_map_request_answered|test_map_ack_cleared_by_training
halfclean_MODULE := test_repair
halfclean_FILTER := test_half_width_switch_on_clean
switchflit_MODULE := test_repair
switchflit_FILTER := test_switch_flit_at_every|test_half_width_switch_at_every
switchlead_MODULE := test_repair
switchlead_FILTER := test_switch_lead_
reset_MODULE := test_reset
reset_FILTER := test_reset_b_while|test_reset_a_while|test_reset_b_with_stalled
resetctrl_MODULE := test_reset
resetctrl_FILTER := test_reset_b_under_long_control
fairness_MODULE := test_repair
fairness_FILTER := test_fairness
regs_MODULE := test_regs
review1_MODULE := test_review
review1_FILTER := test_review_s1_
review2_MODULE := test_review
review2_FILTER := test_review_s2_
review3_MODULE := test_review
review3_FILTER := test_review_s3_
review4_MODULE := test_review
review4_FILTER := test_review_s4_
review5_MODULE := test_review
review5_FILTER := test_review_s5_
review6_MODULE := test_review
review6_FILTER := test_review_s6_
flips_MODULE := test_replay
flips_FILTER := test_single_bit|test_random_ber|test_burst_kills
naks_MODULE := test_replay
naks_FILTER := test_lost_naks
idlegaps_MODULE := test_replay
idlegaps_FILTER := test_idle_gaps
repairtime_MODULE := test_replay
repairtime_FILTER := test_marginal_lane_repair_time
retrain_MODULE := test_replay
retrain_FILTER := test_warm_retrain|test_partner_training
tsepoch_MODULE := test_training_epoch
decidedmask_MODULE := test_replay
decidedmask_FILTER := test_decided_mask_kept
countdown_MODULE := test_replay
countdown_FILTER := test_second_retrain_command_early
countdown2_MODULE := test_replay
countdown2_FILTER := test_second_retrain_command_with_ends
countdownlong_MODULE := test_replay
countdownlong_FILTER := test_second_retrain_command_to_[ab]_at_long|test_second_retrain_command_through
reset2_MODULE := test_replay
reset2_FILTER := test_reset_a_with
fair11_MODULE := test_arbitration
fair11_FILTER := test_fairness_1_to_1
fair31_MODULE := test_arbitration
fair31_FILTER := test_fairness_3_to_1
fair14_MODULE := test_arbitration
fair14_FILTER := test_fairness_1_to_4
fair72_MODULE := test_arbitration
fair72_FILTER := test_fairness_7_to_2
fair255_MODULE := test_arbitration
fair255_FILTER := test_fairness_255_to_1
ctrllength_MODULE := test_arbitration
ctrllength_FILTER := test_control_latency_per
starved_MODULE := test_arbitration
starved_FILTER := test_starved
halfrandom_MODULE := test_arbitration
halfrandom_FILTER := test_half_width
regcollide_MODULE := test_registers
regcollide_FILTER := test_collisions|test_error_response
regirq_MODULE := test_registers
regirq_FILTER := test_interrupts|test_ports_during
linkdown_MODULE := test_registers
linkdown_FILTER := test_link_down_interrupt
resetfair_MODULE := test_registers
resetfair_FILTER := test_reset_of_one_side
models_MODULE := test_models
models_FILTER := test_ack_arrives|test_lost_map_requests|test_partner_reset_while
rewind_MODULE := test_models
rewind_FILTER := test_rewind_while|test_replay_of_flit
latemap_MODULE := test_late_map
latemap_FILTER := test_map_requests_lost
newreq_MODULE := test_late_map
newreq_FILTER := test_newer_request
spare0_MODULE := test_smoke
spare0_PARAMS := SPARE_EN=0
spare0event_MODULE := test_repair
spare0event_FILTER := test_threshold_event_without_spares
spare0event_PARAMS := SPARE_EN=0
countmismatch_MODULE := test_cover
countmismatch_FILTER := test_flit_count_mismatch
crediterror_MODULE := test_cover
crediterror_FILTER := test_credit_count_out_of_range
statuswrite_MODULE := test_cover
statuswrite_FILTER := test_write_to_status
ctrlcredit_MODULE := test_cover
ctrlcredit_FILTER := test_control_credits_never
ctrl0_MODULE := test_smoke
ctrl0_PARAMS := CTRL_EN=0
ctrl0_ENV := KOR_CTRL_EN=0

include $(ROOT)/dv/tm.mk
include $(ROOT)/dv/unit.mk
include $(ROOT)/dv/plink.mk

.DEFAULT_GOAL := test

.PHONY: test model-test model-and-unit sim $(RUNS)

# The model self-test and the unit testbenches share the pool with the runs. The self-test,
# the longest of them, starts first, and the short unit runs fill the pool's tail. The stamp is
# written only when all of them pass, and the target fails without it.
test:
	@rm -f $(BUILD)/model-and-unit.passed
	@$(MAKE) --no-print-directory -k -j$(JOBS) model-test sim model-and-unit; \
	$(SIM_PYTHON) $(ROOT)/dv/tests/check_results.py --known-fail "$(KNOWN_FAIL) $(PLINK_KNOWN_FAIL)" \
		$(foreach run,$(TM_RUNS) $(RUNS) $(PLINK_RUNS),$(BUILD)/$(run)/results.xml); \
	checked=$$?; \
	if [ ! -f $(BUILD)/model-and-unit.passed ]; then \
		echo "test: FAILED because the model self-test or a unit testbench failed"; exit 1; \
	fi; \
	exit $$checked

model-and-unit: model-test unit
	@mkdir -p $(BUILD) && touch $(BUILD)/model-and-unit.passed

model-test:
	cd $(ROOT)/dv/model && PYTHONDONTWRITEBYTECODE=1 $(SIM_PYTHON) -m pytest -q -p no:cacheprovider .

sim: $(TM_RUNS) $(PLINK_RUNS) $(RUNS)

$(BUILD)/sim.f: $(RTL_LISTS) $(TB_SOURCES)
	mkdir -p $(BUILD)
	sed -e '/^\/\//d' -e '/^$$/d' -e 's|^|$(ROOT)/|' $(RTL_LISTS) > $@
	printf '%s\n' $(TB_SOURCES) >> $@

$(RUNS): %: $(BUILD)/sim.f
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	cd $(BUILD)/$@ && env $($@_ENV) \
		COCOTB_TEST_MODULES=$($@_MODULE) COCOTB_TEST_FILTER='$($@_FILTER)' \
		COCOTB_TOPLEVEL=kor_tb_top COCOTB_RANDOM_SEED=$(SEED) \
		COCOTB_RESULTS_FILE=$(BUILD)/$@/results.xml PYTHONDONTWRITEBYTECODE=1 \
		PYTHONPATH=$(ROOT)/dv/tests:$(ROOT)/dv/model \
		$(call sim_cocotb,$(BUILD)/sim.f,kor_tb_top,$($@_PARAMS),$(SEED)) > $(BUILD)/$@/sim.log 2>&1; \
		status=$$?; echo $$status > $(BUILD)/$@/exit_status; tail -n 12 $(BUILD)/$@/sim.log; exit $$status
