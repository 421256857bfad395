# Traffic manager runs (included by dv/Makefile)

TM_LISTS := $(ROOT)/rtl/kor_tm.f $(ROOT)/rtl/kor_d2d_adapter.f $(ROOT)/rtl/kor_tm_checkers.f \
	$(ROOT)/rtl/kor_checkers.f
TM_SOURCES := $(wildcard $(ROOT)/dv/tb_tm/*.sv) $(ROOT)/dv/tb/kor_tb_channel.sv
TM_TOP := kor_tm_tb_top


# Runs: name, test module, test name filter, and optionally the top, its parameters and the
# environment. The longest runs come first so that they start first under make -j.
TM_RUNS := tm_drrpause tm_drrpause1 tm_drrpause2 tm_drrpause3 tm_review10 tm_drrjit tm_drrpause4 \
	tm_fair tm_lossless tm_lossless64 tm_lossless1 tm_pair tm_traffic tm_review2 tm_review4 tm_rate \
	tm_threshold \
	tm_isolation tm_latency tm_exhaust tm_lossyfill tm_backlog tm_review3 tm_review7 \
	tm_review9 tm_extra tm_cover tm_weight0 tm_enable tm_config tm_cut tm_reset tm_regs tm_exhaustwait

tm_rate_MODULE := test_tm_targets
tm_rate_FILTER := test_rate
tm_fair_MODULE := test_tm_targets
tm_fair_FILTER := test_fair_[0-9s]
tm_weight0_MODULE := test_tm_targets
tm_weight0_FILTER := test_fair_weight_zero
tm_latency_MODULE := test_tm_targets
tm_latency_FILTER := test_latency
tm_lossless_MODULE := test_tm_targets
tm_lossless_FILTER := test_lossless
tm_lossless64_MODULE := test_tm_targets
tm_lossless64_FILTER := test_lossless
tm_lossless64_PARAMS := PAUSE_RESPONSE=64
tm_lossless64_ENV := TM_PAUSE_RESPONSE=64
tm_lossless1_MODULE := test_tm_targets
tm_lossless1_FILTER := test_lossless
tm_lossless1_PARAMS := PAUSE_RESPONSE=1
tm_lossless1_ENV := TM_PAUSE_RESPONSE=1
tm_isolation_MODULE := test_tm_targets
tm_isolation_FILTER := test_isolation
tm_threshold_MODULE := test_tm_targets
tm_threshold_FILTER := test_threshold
tm_pair_MODULE := test_tm_pair
tm_pair_TOP := kor_tm_pair_tb
tm_pair_RANDOM := kor_tm kor_d2d_adapter

tm_traffic_MODULE := test_tm_traffic
tm_regs_MODULE := test_tm_registers
tm_cut_MODULE := test_tm_errors
tm_cut_FILTER := test_length_cut
tm_exhaust_MODULE := test_tm_errors
tm_exhaust_FILTER := test_pause_ignored
tm_exhaustwait_MODULE := test_tm_errors
tm_exhaustwait_FILTER := test_pause_behind_exhausted_headroom
tm_lossyfill_MODULE := test_tm_errors
tm_lossyfill_FILTER := test_lossy_fill
tm_backlog_MODULE := test_tm_errors
tm_backlog_FILTER := test_all_queues_backlogged
tm_enable_MODULE := test_tm_errors
tm_enable_FILTER := test_port_disable
tm_config_MODULE := test_tm_errors
tm_config_FILTER := test_config_under_traffic
tm_review2_MODULE := test_tm_review
tm_review2_FILTER := test_tm2_
tm_review3_MODULE := test_tm_review
tm_review3_FILTER := test_tm3_
tm_review4_MODULE := test_tm_review
tm_review4_FILTER := test_tm4_
# A flush that never ends would otherwise run to the default watchdog of 4,000,000 cycles.
# The four tests take about 18,000 cycles together.
tm_review4_ENV := TM_CYCLE_LIMIT=200000
tm_review7_MODULE := test_tm_review
tm_review7_FILTER := test_tm7_
tm_review9_MODULE := test_tm_review
tm_review9_FILTER := test_tm9_
tm_reset_MODULE := test_tm_reset
tm_extra_MODULE := test_tm_extra
TM_RUNS := tm_drrpause tm_drrpause1 tm_drrpause2 tm_drrpause3 tm_review10 tm_drrjit tm_drrpause4 \
	tm_fair tm_lossless tm_lossless64 tm_lossless1 tm_pair tm_traffic tm_review2 tm_review4 tm_rate \
	tm_threshold \

.PHONY: tm-sim $(TM_RUNS)

tm-sim: $(TM_RUNS)

# The manager and the adapter share the RAM wrapper and the counter, so each file is
# listed once
$(BUILD)/tm_sim.f: $(TM_LISTS) $(TM_SOURCES)
	mkdir -p $(BUILD)
	sed -e '/^\/\//d' -e '/^$$/d' -e 's|^|$(ROOT)/|' $(TM_LISTS) | awk '!seen[$$0]++' > $@
	printf '%s\n' $(TM_SOURCES) >> $@

# The random start state goes to the manager, and in the pair run to the adapters as well
tm_top = $(or $($@_TOP),$(TM_TOP))
$(TM_RUNS): SIM_RANDOM_MODULES = $(or $($@_RANDOM),kor_tm)

$(TM_RUNS): %: $(BUILD)/tm_sim.f
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	cd $(BUILD)/$@ && env $($@_ENV) \
		COCOTB_TEST_MODULES=$($@_MODULE) COCOTB_TEST_FILTER='$($@_FILTER)' \
		COCOTB_TOPLEVEL=$(tm_top) COCOTB_RANDOM_SEED=$(SEED) \
		COCOTB_RESULTS_FILE=$(BUILD)/$@/results.xml PYTHONDONTWRITEBYTECODE=1 \
		PYTHONPATH=$(ROOT)/dv/tests:$(ROOT)/dv/model \
		$(call sim_cocotb,$(BUILD)/tm_sim.f,$(tm_top),$($@_PARAMS),$(SEED)) \
		> $(BUILD)/$@/sim.log 2>&1; \
		status=$$?; echo $$status > $(BUILD)/$@/exit_status; tail -n 12 $(BUILD)/$@/sim.log; exit $$status
