# Formal proofs, one SymbiYosys task per target, each in its own folder under BUILD_DIR

SBY ?= sby
BUILD_DIR ?= ../build/formal

PROOFS := \
	class_fifo-depth2 \
	class_fifo-depth3 \
	class_fifo-depth4 \
	class_fifo-cover \
	class_arb-prove \
	class_arb-cover \
	lane_map-function18 \
	lane_map-function16 \
	lane_map-pipeline18 \
	lane_map-pipeline16 \
	lane_map-cover \
	retry_rx-delivery \
	retry_rx-requests \
	retry_rx-delivery_cover \
	retry_rx-requests_cover \
	retry_tx-prove \
	retry_tx-cover \
	rx_class_store-depth4 \
	rx_class_store-depth5 \
	rx_class_store-depth32 \
	rx_class_store-depth128 \
	rx_class_store-cover \
	sideband_reset-mutant \
	sideband_reset-handoff \
	sideband_reset-cover_mutant \
	sideband_reset-cover_handoff \
	tm_buf_mgr-prove \
	tm_buf_mgr-cover \
	tm_egress-prove \
	tm_egress-cover \
	tm_qmgr-prove \
	tm_qmgr-cover \
	tm_sched-port0 \
	tm_sched-port1 \
	tm_sched-bound0 \
	tm_sched-bound1 \
	tm_sched-cover

# The slowest tasks start first, so that the short ones fill the cores behind them
LONG_PROOFS := tm_qmgr-prove retry_rx-delivery tm_sched-bound0 tm_sched-bound1 class_arb-prove \
	tm_sched-cover

# ABC can hang with a long TMPDIR when TERM is unset, as it is in CI, so keep it short.
export TMPDIR := /tmp

# The proofs are independent, so they run side by side on every core
MAKEFLAGS += -j$(shell nproc)

.PHONY: all summary $(PROOFS)

all: summary

# A proof counts only if sby left its PASS file. A failed, undecided or broken proof
# leaves none, and the summary then fails.
summary: $(LONG_PROOFS) $(PROOFS)
	@passed=0; failed=0; \
	for proof in $(PROOFS); do \
		if [ -f $(BUILD_DIR)/$$proof/PASS ]; then passed=$$((passed + 1)); \
		else failed=$$((failed + 1)); echo "formal: $$proof did not pass"; \
		tail -n 4 $(BUILD_DIR)/$$proof.log; fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Mutant row 10 of the mutant table, with its module renamed so that it sits beside the engine
$(BUILD_DIR)/kor_sideband_mutant.sv: ../rtl/kor_sideband.sv ../dv/mutants/table.tsv
	@mkdir -p $(BUILD_DIR)
	python3 ../dv/mutants/run.py --write 10 $@.row
	sed 's/^module kor_sideband #/module kor_sideband_mutant #/' $@.row > $@.tmp
	grep -q '^module kor_sideband_mutant #' $@.tmp
	mv $@.tmp $@

sideband_reset-mutant sideband_reset-cover_mutant: $(BUILD_DIR)/kor_sideband_mutant.sv

$(PROOFS):
	@rm -rf $(BUILD_DIR)/$@
	@mkdir -p $(BUILD_DIR)
	@echo "formal: running $@"
	@start=$$(date +%s); \
	$(SBY) -f -d $(BUILD_DIR)/$@ $(word 1,$(subst -, ,$@)).sby $(word 2,$(subst -, ,$@)) \
		> $(BUILD_DIR)/$@.log 2>&1; \
	echo "formal: $@ $$(tail -n 1 $(BUILD_DIR)/$@.log | sed 's/.*DONE/DONE/') in $$(($$(date +%s) - start)) s"
