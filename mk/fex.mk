# Field extraction engine

BUILD_DIR ?= build
RTL_DIR ?= rtl
DV_DIR ?= dv

FEX_BUILD = $(BUILD_DIR)/fex
FEX_LIST = $(RTL_DIR)/fex/fex.f
FEX_RTL = $(wildcard $(RTL_DIR)/fex/*.v $(RTL_DIR)/fex/*.vh $(RTL_DIR)/fex/*.f \
            $(RTL_DIR)/common/*.v $(RTL_DIR)/include/*.vh)
FEX_SMOKE_SOURCES = $(DV_DIR)/fex_smoke/fex_smoke.cpp

LINT_TOPS += kn_fex:$(FEX_LIST)
ELAB_TOPS += kn_fex:$(FEX_LIST)
TEST_TARGETS += test-fex-smoke

# Smoke test with the bound checker
$(FEX_BUILD)/smoke/Vkn_fex: $(FEX_SMOKE_SOURCES) $(FEX_RTL) $(DV_DIR)/sva/kn_fex_chk.sv sw/include/kn_ucode.h
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) --top-module kn_fex -Mdir $(@D) -o $(@F) \
	    -Wno-UNUSEDPARAM -F $(FEX_LIST) $(KN_COMMON_SVA) $(DV_DIR)/sva/kn_fex_chk.sv \
	    -CFLAGS -std=c++17 -CFLAGS -I$(abspath sw/include) $(abspath $(FEX_SMOKE_SOURCES))

test-fex-smoke.build: $(FEX_BUILD)/smoke/Vkn_fex

test-fex-smoke: test-fex-smoke.build
	$(FEX_BUILD)/smoke/Vkn_fex
