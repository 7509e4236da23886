# Receive and packet buffer

RX_LIST = $(RTL_DIR)/rx/rx.f
RX_BUILD = $(BUILD_DIR)/rx
RX_RTL = $(wildcard $(RTL_DIR)/rx/*.v $(RTL_DIR)/rx/*.f $(RTL_DIR)/include/*.vh $(RTL_DIR)/common/*.v \
    $(RTL_DIR)/common/*.vh)
RX_SVA = $(DV_DIR)/sva/kn_rx_chk.sv $(DV_DIR)/sva/kn_pbuf_chk.sv
RX_SMOKE_SOURCES = $(DV_DIR)/rx_smoke/tb_rx_smoke.cpp $(DV_DIR)/rx_smoke/kn_rx_smoke_top.sv

LINT_TOPS += kn_rx:$(RX_LIST)
LINT_TOPS += kn_pbuf:$(RX_LIST)
ELAB_TOPS += kn_rx:$(RX_LIST)
ELAB_TOPS += kn_pbuf:$(RX_LIST)
TEST_TARGETS += test-rx-smoke

# Smoke test of both blocks together, with the bound checkers
$(RX_BUILD)/smoke/Vkn_rx_smoke_top: $(RX_SMOKE_SOURCES) $(RX_RTL) $(RX_SVA)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) --top-module kn_rx_smoke_top -Mdir $(@D) -o $(@F) \
	    -Wno-UNUSEDPARAM -F $(RX_LIST) $(KN_COMMON_SVA) $(RX_SVA) $(DV_DIR)/rx_smoke/kn_rx_smoke_top.sv \
	    -CFLAGS -std=c++17 $(abspath $(DV_DIR)/rx_smoke/tb_rx_smoke.cpp)

test-rx-smoke.build: $(RX_BUILD)/smoke/Vkn_rx_smoke_top

test-rx-smoke: test-rx-smoke.build
	$(RX_BUILD)/smoke/Vkn_rx_smoke_top
