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

# FEC decoder: flits and expected results come from a Python script with reedsolo, and the
# testbench reads them from the run folder. Its flops start from a random state.
FEC_UNIT_RUN := unit_plink_fec

.PHONY: $(FEC_UNIT_RUN)

unit: $(FEC_UNIT_RUN)

$(FEC_UNIT_RUN): SIM_RANDOM_MODULES := kor_plink_fec_dec
$(FEC_UNIT_RUN):
	rm -rf $(BUILD)/$@ && mkdir -p $(BUILD)/$@
	cd $(ROOT) && $(SIM_PYTHON) dv/unit/kor_plink_fec_vectors.py --out $(BUILD)/$@ --seed $(SEED) \
		> $(BUILD)/$@/sim.log 2>&1 && \
		$(call sim_unit,dv/unit/kor_plink_fec.f,kor_plink_fec_tb,$(SEED)) \
		$(call SIM_RANDOM_INIT,$(SEED)) +vectors=$(BUILD)/$@ >> $(BUILD)/$@/sim.log 2>&1; \
		status=$$?; tail -n 3 $(BUILD)/$@/sim.log; \
		if [ $$status -ne 0 ] || ! grep -Eq '$(UNIT_PASS)' $(BUILD)/$@/sim.log; then \
			echo "$@: FAIL (exit status $$status)"; exit 1; fi; \
		echo "$@: PASS"
