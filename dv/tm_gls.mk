# Gate-level runs of the traffic manager: its synthesized netlist in the manager's harness.
# `make gls` at the top synthesizes first. TM_NETLIST names the netlist.

include $(dir $(lastword $(MAKEFILE_LIST)))Makefile
include $(ROOT)/tools/gls.mk

TM_NETLIST ?= $(ROOT)/build/synth-tm/kor_tm.v
TM_GLS_BUILD ?= $(ROOT)/build/gls-tm

GL_MACRO_MODELS := $(foreach macro,fakeram7_128x64 fakeram7_256x256 fakeregfile_128x64 \
	fakeregfile_32x46,$(ROOT)/dv/gl/$(macro).sv)
GL_MACRO_TEST := $(GL_MACRO_MODELS) $(ROOT)/dv/gl/kor_gl_ram_check.sv \
	$(ROOT)/dv/gl/kor_gl_regfile_check.sv $(ROOT)/dv/gl/kor_gl_macro_test.sv

# The harness without the bound checkers of rtl/kor_tm_checkers.f, which name modules
# that the flat netlist does not have
TM_GL_SOURCES := $(ROOT)/dv/tb_tm/kor_tm_tb_top.sv $(ROOT)/dv/gl/fakeram7_256x256.sv \
	$(ROOT)/dv/gl/kor_gl_tm_known_checker.sv

# Runs: bring-up, traffic and the start from X
TM_GLS_RUNS := tm_bringup tm_traffic tm_xstart
gl_tm_bringup_MODULE := test_tm_registers,test_tm_reset
gl_tm_bringup_FILTER := test_reset_values|test_first_cycle_after_reset
gl_tm_traffic_MODULE := test_tm_gate_level
gl_tm_traffic_FILTER := test_traffic_mixed
gl_tm_xstart_MODULE := test_tm_gate_level
gl_tm_xstart_FILTER := test_x_start

.DEFAULT_GOAL := tm-gls
.PHONY: tm-gls tm-macro-models $(addprefix gl-,$(TM_GLS_RUNS))

tm-gls: tm-macro-models
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(JOBS) \
		$(addprefix gl-,$(TM_GLS_RUNS)); \
	$(SIM_PYTHON) $(ROOT)/dv/tests/check_results.py \
		$(foreach run,$(TM_GLS_RUNS),$(TM_GLS_BUILD)/$(run)/results.xml)

# The data banks' macro model against its Liberty, then every model against plain arrays
tm-macro-models:
	mkdir -p $(TM_GLS_BUILD)/macros
	$(SIM_PYTHON) $(ROOT)/dv/gl/check_liberty.py --lib-dir $(GLS_MACRO_LIBS) fakeram7_256x256
	printf '%s\n' $(GL_MACRO_TEST) > $(TM_GLS_BUILD)/macros/test.f
	cd $(TM_GLS_BUILD)/macros && \
		$(call sim_gls_plain,test.f,kor_gl_macro_test,$(SEED)) > sim.log 2>&1; \
		status=$$?; tail -n 5 sim.log; exit $$status

$(TM_GLS_BUILD)/sim.f: $(TM_GL_SOURCES) $(TM_NETLIST)
	mkdir -p $(TM_GLS_BUILD)
	printf '%s\n' $(TM_GL_SOURCES) $(abspath $(TM_NETLIST)) > $@

$(addprefix gl-,$(TM_GLS_RUNS)): gl-%: $(TM_GLS_BUILD)/sim.f
	rm -rf $(TM_GLS_BUILD)/$* && mkdir -p $(TM_GLS_BUILD)/$*
	cd $(TM_GLS_BUILD)/$* && env \
		COCOTB_TEST_MODULES=$(gl_$*_MODULE) COCOTB_TEST_FILTER='$(gl_$*_FILTER)' \
		COCOTB_TOPLEVEL=kor_tm_tb_top COCOTB_RANDOM_SEED=$(SEED) \
		COCOTB_RESULTS_FILE=$(TM_GLS_BUILD)/$*/results.xml PYTHONDONTWRITEBYTECODE=1 \
		PYTHONPATH=$(ROOT)/dv/tests:$(ROOT)/dv/model \
		$(call sim_gls_x_cocotb,$(TM_GLS_BUILD)/sim.f,kor_tm_tb_top,KOR_TM_NETLIST,$(SEED)) \
		> $(TM_GLS_BUILD)/$*/sim.log 2>&1; \
		status=$$?; echo $$status > $(TM_GLS_BUILD)/$*/exit_status; \
		tail -n 12 $(TM_GLS_BUILD)/$*/sim.log; exit $$status
