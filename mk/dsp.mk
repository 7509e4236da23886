# Flow-ordered dispatcher

DSP_LIST = $(RTL_DIR)/dsp/dsp.f
DSP_BUILD = $(BUILD_DIR)/dsp
DSP_RTL = $(wildcard $(RTL_DIR)/dsp/*.v $(RTL_DIR)/dsp/*.vh $(RTL_DIR)/dsp/*.f \
    $(RTL_DIR)/common/*.v $(RTL_DIR)/common/*.vh $(RTL_DIR)/include/*.vh)
DSP_SVA = $(DV_DIR)/sva/kn_dsp_chk.sv
DSP_SMOKE_SOURCES = $(DV_DIR)/dsp_smoke/tb_dsp_smoke.cpp

LINT_TOPS += kn_dsp:$(DSP_LIST)
LINT_TOPS += kn_dsp_lock:$(DSP_LIST)
ELAB_TOPS += kn_dsp:$(DSP_LIST)
TEST_TARGETS += test-dsp-smoke

.PHONY: test-dsp-smoke test-dsp-smoke.build

# Dispatcher against models of the parser, the cache and the cluster, with the bound checkers
$(DSP_BUILD)/smoke/Vkn_dsp: $(DSP_SMOKE_SOURCES) $(DSP_RTL) $(DSP_SVA)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) --top-module kn_dsp -Mdir $(@D) -o $(@F) \
	    -Wno-UNUSEDPARAM -F $(DSP_LIST) $(KN_COMMON_SVA) $(DSP_SVA) \
	    -CFLAGS -std=c++17 $(abspath $(DSP_SMOKE_SOURCES))

test-dsp-smoke.build: $(DSP_BUILD)/smoke/Vkn_dsp

test-dsp-smoke: test-dsp-smoke.build
	$(DSP_BUILD)/smoke/Vkn_dsp
