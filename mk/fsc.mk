# Flow-state cache and flow lookup

BUILD_DIR ?= build
RTL_DIR ?= rtl
DV_DIR ?= dv

FSC_BUILD = $(BUILD_DIR)/fsc
FSC_LIST = $(RTL_DIR)/fsc/fsc.f
FSC_RTL = $(wildcard $(RTL_DIR)/fsc/*.v $(RTL_DIR)/fsc/*.vh $(RTL_DIR)/fsc/*.f \
            $(RTL_DIR)/common/*.v $(RTL_DIR)/common/*.vh $(RTL_DIR)/include/*.vh)
FSC_SVA = $(DV_DIR)/sva/kn_fsc_chk.sv $(DV_DIR)/sva/kn_flk_chk.sv
FSC_SMOKE_SOURCES = $(DV_DIR)/fsc_smoke/tb_fsc_smoke.cpp
FSC_SMOKE_TOP = $(DV_DIR)/fsc_smoke/kn_fsc_smoke_top.v

LINT_TOPS += kn_fsc:$(FSC_LIST) kn_flk:$(FSC_LIST)
ELAB_TOPS += kn_fsc:$(FSC_LIST) kn_flk:$(FSC_LIST)
TEST_TARGETS += test-fsc-smoke

.PHONY: test-fsc-smoke test-fsc-smoke.build

# Cache and lookup together against a DRAM model, with the bound checkers
$(FSC_BUILD)/smoke/Vkn_fsc_smoke_top: $(FSC_SMOKE_SOURCES) $(FSC_SMOKE_TOP) $(FSC_RTL) $(FSC_SVA)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) --top-module kn_fsc_smoke_top -Mdir $(@D) -o $(@F) \
	    -Wno-UNUSEDPARAM -F $(FSC_LIST) $(FSC_SMOKE_TOP) $(KN_COMMON_SVA) $(FSC_SVA) \
	    -CFLAGS -std=c++17 $(abspath $(FSC_SMOKE_SOURCES))

test-fsc-smoke.build: $(FSC_BUILD)/smoke/Vkn_fsc_smoke_top

test-fsc-smoke: test-fsc-smoke.build
	$(FSC_BUILD)/smoke/Vkn_fsc_smoke_top
