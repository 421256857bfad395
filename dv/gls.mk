# Gate-level runs: adapter A is the synthesized netlist of the default build, B stays RTL.
# `make gls` at the top synthesizes first. NETLIST names the netlist.

include $(dir $(lastword $(MAKEFILE_LIST)))Makefile
include $(ROOT)/tools/gls.mk

NETLIST ?= $(ROOT)/build/synth/kor_d2d_adapter.v
GLS_BUILD ?= $(ROOT)/build/gls

MACROS := fakeram7_128x64 fakeregfile_128x64 fakeregfile_32x46
MACRO_MODELS := $(foreach macro,$(MACROS),$(ROOT)/dv/gl/$(macro).sv)
MACRO_TEST := $(MACRO_MODELS) $(ROOT)/dv/gl/fakeram7_256x256.sv \
	$(ROOT)/dv/gl/kor_gl_ram_check.sv $(ROOT)/dv/gl/kor_gl_regfile_check.sv \
	$(ROOT)/dv/gl/kor_gl_macro_test.sv
GL_HARNESS := $(MACRO_MODELS) $(ROOT)/dv/gl/kor_gl_known_checker.sv

# Runs on the netlist: the bring-up and traffic runs of the Makefile, and the start from X
GLS_RUNS := bringup traffic xstart
xstart_MODULE := test_gate_level
xstart_FILTER := test_x_start

.DEFAULT_GOAL := gls
.PHONY: gls macro-models $(addprefix gl-,$(GLS_RUNS))

gls: macro-models
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(JOBS) \
		$(addprefix gl-,$(GLS_RUNS)); \
	$(SIM_PYTHON) $(ROOT)/dv/tests/check_results.py \
		$(foreach run,$(GLS_RUNS),$(GLS_BUILD)/$(run)/results.xml)

# Macro models: pins and arcs against the Liberty, then the models against plain arrays
macro-models:
	mkdir -p $(GLS_BUILD)/macros
	$(SIM_PYTHON) $(ROOT)/dv/gl/check_liberty.py --lib-dir $(GLS_MACRO_LIBS) $(MACROS)
	printf '%s\n' $(MACRO_TEST) > $(GLS_BUILD)/macros/test.f
	cd $(GLS_BUILD)/macros && $(call sim_gls_plain,test.f,kor_gl_macro_test,$(SEED)) > sim.log 2>&1; \
		status=$$?; tail -n 4 sim.log; exit $$status

$(GLS_BUILD)/netlist.v: $(NETLIST)
	mkdir -p $(GLS_BUILD)
	$(call gls_rename,$<,$@)

$(GLS_BUILD)/sim.f: $(RTL_LISTS) $(TB_SOURCES) $(GL_HARNESS) $(GLS_BUILD)/netlist.v
	mkdir -p $(GLS_BUILD)
	sed -e '/^\/\//d' -e '/^$$/d' -e 's|^|$(ROOT)/|' $(RTL_LISTS) > $@
	printf '%s\n' $(TB_SOURCES) $(GL_HARNESS) $(GLS_BUILD)/netlist.v >> $@

$(addprefix gl-,$(GLS_RUNS)): gl-%: $(GLS_BUILD)/sim.f
	rm -rf $(GLS_BUILD)/$* && mkdir -p $(GLS_BUILD)/$*
	cd $(GLS_BUILD)/$* && env $($*_ENV) \
		COCOTB_TEST_MODULES=$($*_MODULE) COCOTB_TEST_FILTER='$($*_FILTER)' \
		COCOTB_TOPLEVEL=kor_tb_top COCOTB_RANDOM_SEED=$(SEED) \
		COCOTB_RESULTS_FILE=$(GLS_BUILD)/$*/results.xml PYTHONDONTWRITEBYTECODE=1 \
		PYTHONPATH=$(ROOT)/dv/tests:$(ROOT)/dv/model \
		$(call sim_gls_cocotb,$(GLS_BUILD)/sim.f,kor_tb_top,KOR_NETLIST_A,$(SEED)) \
		> $(GLS_BUILD)/$*/sim.log 2>&1; \
		status=$$?; echo $$status > $(GLS_BUILD)/$*/exit_status; \
		tail -n 12 $(GLS_BUILD)/$*/sim.log; exit $$status
