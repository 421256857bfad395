# Package link runs (included by dv/Makefile)

PLINK_LISTS := $(ROOT)/rtl/kor_plink.f $(ROOT)/rtl/kor_plink_checkers.f
PLINK_TB_SOURCES := $(ROOT)/dv/tb_plink/kor_plink_tb_pkg.sv \
	$(ROOT)/dv/tb/kor_tb_axis_checker.sv $(ROOT)/dv/tb/kor_tb_beat_sampler.sv \
	$(ROOT)/dv/tb/kor_tb_latency.sv $(ROOT)/dv/tb/kor_tb_port_counter.sv \
	$(ROOT)/dv/tb_plink/kor_plink_tb_channel.sv $(ROOT)/dv/tb_plink/kor_plink_tb_reset_checker.sv \
	$(ROOT)/dv/tb_plink/kor_plink_tb_top.sv
PLINK_TOP := kor_plink_tb_top

# The traffic manager in front of a link pair. Files that both blocks list are kept once.
PLINK_TM_LISTS := $(ROOT)/rtl/kor_tm.f $(ROOT)/rtl/kor_plink.f $(ROOT)/rtl/kor_tm_checkers.f \
	$(ROOT)/rtl/kor_plink_checkers.f
PLINK_TM_SOURCES := $(ROOT)/dv/tb_plink/kor_plink_tb_pkg.sv \
	$(ROOT)/dv/tb_plink/kor_plink_tb_channel.sv $(ROOT)/dv/tb_plink/kor_plink_tm_pair_tb.sv

# Runs: name, test module, test name filter, and optionally the top parameters and the
# environment. The longest runs come first so that they start first under make -j.
PLINK_RUNS := plink_fair plink_regs plink_stale plink_fairloss plink_pl1 plink_replay plink_errors \
	plink_pl3 plink_mixed plink_models plink_regirq plink_util16 plink_loss plink_isolation \
	plink_regcount plink_lanes plink_inject plink_tm plink_ber plink_util64 plink_latency \
	plink_utilone plink_fec plink_reset plink_deadlane plink_recovery plink_resetone \
	plink_retrain plink_countdown plink_countlong plink_training plink_lockloss plink_cells plink_ctrl0 plink_bringup plink_first

# Runs that fail on the current design for a fault in the design, reported by the summary
# without failing it
PLINK_KNOWN_FAIL :=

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
plink_ctrl0_MODULE := test_plink_link,test_plink_smoke
plink_ctrl0_FILTER := test_bring_up$$|test_one_cell_each_way|test_control_left_out
plink_ctrl0_PARAMS := CTRL_EN=0
plink_ctrl0_ENV := PLINK_CTRL_EN=0

# Registers: reset values and access types, configuration, interrupts, lane statistics,
# collisions and the counters against the model
plink_regs_MODULE := test_plink_registers
plink_regs_FILTER := test_reset_values_and_access$$|test_configuration
plink_regirq_MODULE := test_plink_registers
plink_regirq_FILTER := test_interrupts|test_lane_threshold|test_collisions
plink_regcount_MODULE := test_plink_registers
plink_regcount_FILTER := test_counters_against_model
plink_training_MODULE := test_plink_training
plink_training_FILTER := test_training_skew_and_order
plink_deadlane_MODULE := test_plink_training
plink_deadlane_FILTER := test_dead_lane
plink_lockloss_MODULE := test_plink_training
plink_lockloss_FILTER := test_lock_loss_in_traffic
plink_retrain_MODULE := test_plink_training
plink_retrain_FILTER := test_retrain_limit|test_management_retrain
plink_countdown_MODULE := test_plink_training
plink_countdown_FILTER := test_retrain_in_countdown_from_reset|test_second_retrain_in_partner_countdown
plink_countlong_MODULE := test_plink_training
plink_countlong_FILTER := test_second_retrain_late_in_partner_countdown
plink_reset_MODULE := test_plink_reset
plink_reset_FILTER := test_reset_[ab]_with_gap
plink_resetone_MODULE := test_plink_reset
plink_resetone_FILTER := test_reset_one_side_in_traffic
plink_first_MODULE := test_plink_reset
plink_first_FILTER := test_first_cycle_after_reset
plink_tm_MODULE := test_plink_smoke
plink_tm_FILTER := test_manager_feeds_link_pair
plink_tm_TOP := kor_plink_tm_pair_tb
plink_tm_LIST := $(BUILD)/plink_tm_sim.f
plink_tm_RANDOM := kor_tm kor_plink

# Replay, review cases and error cases at a 64-cycle channel
plink_pl1_MODULE := test_plink_replay
plink_pl1_FILTER := test_request_header_lost|test_two_reverse_flits_lost|test_replay_lost|test_request_at_warm_retrain
plink_pl3_MODULE := test_plink_replay
plink_pl3_FILTER := test_replayed_twice_behind_gap|test_protocol_error_cold_restart
plink_replay_MODULE := test_plink_replay
plink_replay_FILTER := test_miscorrected_flit|test_burst_on_replay|test_reverse_flit_lost|test_window_full
plink_errors_MODULE := test_plink_replay
plink_errors_FILTER := test_sequence_wrap|test_class_buffer_full_behind_gap|test_request_timeout_written_in_use
plink_stale_MODULE := test_plink_replay
plink_stale_FILTER := test_stale_replays_after_warm_retrain

# Counterexamples of the replay models, at a 16-cycle channel
plink_models_MODULE := test_plink_models
plink_models_FILTER := test_request_numbers_past_half_window

plink_util16_MODULE := test_plink_targets
plink_util16_FILTER := test_utilization_16_
plink_util64_MODULE := test_plink_targets
plink_util64_FILTER := test_utilization_64_
plink_utilone_MODULE := test_plink_targets
plink_utilone_FILTER := test_utilization_one_port
plink_fec_MODULE := test_plink_targets
plink_fec_FILTER := test_fec_
plink_loss_MODULE := test_plink_targets
plink_loss_FILTER := test_uncorrectable_1_percent
plink_ber_MODULE := test_plink_targets
plink_ber_FILTER := test_random_bit_errors
plink_recovery_MODULE := test_plink_targets
plink_recovery_FILTER := test_recovery_
plink_isolation_MODULE := test_plink_targets
plink_isolation_FILTER := test_isolation_
plink_fair_MODULE := test_plink_targets
plink_fair_FILTER := test_fair_[0-9]_to_[0-9]_and_
plink_fairloss_MODULE := test_plink_targets
plink_fairloss_FILTER := test_fair_7_to_1_loss$$|test_fair_1_to_7_loss$$
plink_latency_MODULE := test_plink_targets
plink_latency_FILTER := test_control_latency_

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

$(BUILD)/plink_tm_sim.f: $(PLINK_TM_LISTS) $(PLINK_TM_SOURCES)
	mkdir -p $(BUILD)
	sed -e '/^\/\//d' -e '/^$$/d' -e 's|^|$(ROOT)/|' $(PLINK_TM_LISTS) | awk '!seen[$$0]++' > $@
	printf '%s\n' $(PLINK_TM_SOURCES) >> $@

# The harness with the design, with the design's waivers and those of the harness
PLINK_TB_WAIVERS := $(ROOT)/rtl/kor_lint.vlt $(wildcard $(ROOT)/rtl/kor_plink_lint.vlt) \
	$(ROOT)/dv/tb_plink/kor_plink_tb_lint.vlt

plink-lint: $(BUILD)/plink_sim.f
	verilator --lint-only -Wall --assert --timing --top-module $(PLINK_TOP) $(PLINK_TB_WAIVERS) -f $<
	slang --quiet --top $(PLINK_TOP) -f $<

$(PLINK_RUNS): SIM_RANDOM_MODULES = $(or $($@_RANDOM),kor_plink)

plink_top = $(or $($@_TOP),$(PLINK_TOP))
plink_list = $(or $($@_LIST),$(BUILD)/plink_sim.f)

$(PLINK_RUNS): %: $(BUILD)/plink_sim.f $(BUILD)/plink_tm_sim.f
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	cd $(BUILD)/$@ && env $($@_ENV) \
		COCOTB_TEST_MODULES=$($@_MODULE) COCOTB_TEST_FILTER='$($@_FILTER)' \
		COCOTB_TOPLEVEL=$(plink_top) COCOTB_RANDOM_SEED=$(SEED) \
		COCOTB_RESULTS_FILE=$(BUILD)/$@/results.xml PYTHONDONTWRITEBYTECODE=1 \
		PYTHONPATH=$(ROOT)/dv/tests:$(ROOT)/dv/model \
		$(call sim_cocotb,$(plink_list),$(plink_top),$($@_PARAMS),$(SEED)) \
		> $(BUILD)/$@/sim.log 2>&1; \
		status=$$?; echo $$status > $(BUILD)/$@/exit_status; tail -n 12 $(BUILD)/$@/sim.log; exit $$status
