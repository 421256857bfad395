# Unit testbenches of the traffic manager (included by dv/Makefile). Each testbench checks
# itself and ends with a summary line. A run passes when the simulator exits 0 and that line
# reports no failure.

UNIT_RUNS := unit_qmgr unit_admit unit_write unit_read unit_regs
UNIT_PASS := ^(kor_tm_[a-z]+_tb: )?(PASS|[0-9]+ passed, 0 failed)| 0 errors: PASS$$

.PHONY: unit $(UNIT_RUNS)

unit: $(UNIT_RUNS)

$(UNIT_RUNS): unit_%:
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	cd $(ROOT) && $(call sim_unit,dv/unit/kor_tm_$*.f,kor_tm_$*_tb,$(SEED)) \
		> $(BUILD)/$@/sim.log 2>&1; \
		status=$$?; tail -n 3 $(BUILD)/$@/sim.log; \
		if [ $$status -ne 0 ] || ! grep -Eq '$(UNIT_PASS)' $(BUILD)/$@/sim.log; then \
			echo "$@: FAIL (exit status $$status)"; exit 1; fi; \
		echo "$@: PASS"
