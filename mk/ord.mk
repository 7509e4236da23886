# Reorder buffer, editor and transmit

ORD_LIST = $(RTL_DIR)/ord/ord.f
ORD_BUILD = $(BUILD_DIR)/ord
ORD_RTL = $(wildcard $(RTL_DIR)/ord/*.v $(RTL_DIR)/ord/*.vh $(RTL_DIR)/ord/*.f $(RTL_DIR)/rx/*.v \
    $(RTL_DIR)/rx/*.f $(RTL_DIR)/common/*.v $(RTL_DIR)/common/*.vh $(RTL_DIR)/include/*.vh)
ORD_SVA = $(DV_DIR)/sva/kn_ord_chk.sv $(DV_DIR)/sva/kn_fmo_chk.sv $(DV_DIR)/sva/kn_tx_chk.sv
ORD_SMOKE_TOP = $(DV_DIR)/ord_smoke/kn_ord_smoke_top.sv
ORD_SMOKE_SOURCES = $(DV_DIR)/ord_smoke/tb_ord_smoke.cpp $(DV_DIR)/ord_smoke/kn_edit_model.cpp \
    $(DV_DIR)/ord_smoke/kn_edit_model.h

LINT_TOPS += kn_ord:$(ORD_LIST)
LINT_TOPS += kn_fmo:$(ORD_LIST)
LINT_TOPS += kn_tx:$(ORD_LIST)
ELAB_TOPS += kn_ord:$(ORD_LIST)
ELAB_TOPS += kn_fmo:$(ORD_LIST)
ELAB_TOPS += kn_tx:$(ORD_LIST)
TEST_TARGETS += test-ord-smoke

# Back end behind kn_rx and kn_pbuf, with the bound checkers
$(ORD_BUILD)/smoke/Vkn_ord_smoke_top: $(ORD_SMOKE_SOURCES) $(ORD_SMOKE_TOP) $(ORD_RTL) $(ORD_SVA)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) --top-module kn_ord_smoke_top -Mdir $(@D) -o $(@F) \
	    -Wno-UNUSEDPARAM -Wno-MODDUP -F $(RTL_DIR)/rx/rx.f -F $(ORD_LIST) $(KN_COMMON_SVA) $(ORD_SVA) $(ORD_SMOKE_TOP) \
	    -CFLAGS -std=c++17 $(abspath $(DV_DIR)/ord_smoke/tb_ord_smoke.cpp) \
	    $(abspath $(DV_DIR)/ord_smoke/kn_edit_model.cpp)

test-ord-smoke.build: $(ORD_BUILD)/smoke/Vkn_ord_smoke_top

test-ord-smoke: test-ord-smoke.build
	$(ORD_BUILD)/smoke/Vkn_ord_smoke_top
