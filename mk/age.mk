# Aging and scrub

BUILD_DIR ?= build
RTL_DIR ?= rtl
DV_DIR ?= dv

AGE_BUILD = $(BUILD_DIR)/age
AGE_LIST = $(RTL_DIR)/age/age.f
AGE_RTL = $(wildcard $(RTL_DIR)/age/*.v $(RTL_DIR)/age/*.vh $(RTL_DIR)/age/*.f $(RTL_DIR)/fex/kn_fex_hash.v \
            $(RTL_DIR)/common/*.v $(RTL_DIR)/common/*.vh $(RTL_DIR)/include/*.vh)
AGE_SVA = $(DV_DIR)/sva/kn_age_chk.sv
AGE_SOURCES = $(DV_DIR)/age/tb_age.cpp

LINT_TOPS += kn_age:$(AGE_LIST)
ELAB_TOPS += kn_age:$(AGE_LIST)
TEST_TARGETS += test-age

.PHONY: test-age test-age.build test-age-period

# Unit test against models of the lookup, the dispatcher and the scrub ports, with the checker
$(AGE_BUILD)/Vkn_age: $(AGE_SOURCES) $(AGE_RTL) $(AGE_SVA)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) --top-module kn_age -Mdir $(@D) -o $(@F) \
	    -Wno-UNUSEDPARAM -F $(AGE_LIST) $(KN_COMMON_SVA) $(AGE_SVA) \
	    -CFLAGS -std=c++17 $(abspath $(AGE_SOURCES))

test-age.build: $(AGE_BUILD)/Vkn_age

test-age: test-age.build
	$(AGE_BUILD)/Vkn_age

# Walk period of the full table at the highest rate, outside the regular tests
test-age-period: test-age.build
	$(AGE_BUILD)/Vkn_age --period
