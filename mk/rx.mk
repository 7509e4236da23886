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

# Synthesis of kn_rx alone in the reference flow
RX_SYN_DIR = syn/rx
RX_SYN_BUILD = $(abspath $(BUILD_DIR))/syn_rx
FLOW_HOME ?= /opt/orfs/flow
RX_STA_LIBS = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,\
                $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group)) \
              $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_32x46.lib

.PHONY: synth-rx

synth-rx:
	@mkdir -p $(RX_SYN_BUILD)
	@echo "synth-rx: synthesis of kn_rx into $(RX_SYN_BUILD)"
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath $(RX_SYN_DIR))/config.mk \
	    KN_RTL_DIR=$(abspath $(RTL_DIR)) WORK_HOME=$(RX_SYN_BUILD) synth-report
	@echo "synth-rx: slow-corner flop-to-flop timing of the netlist"
	KN_STA_LIBS="$(RX_STA_LIBS)" KN_STA_NETLIST=$(RX_SYN_BUILD)/results/asap7/kn_rx/base/1_2_yosys.v \
	    KN_STA_SDC=$(abspath $(RX_SYN_DIR))/constraint.sdc \
	    KN_STA_REPORT=$(RX_SYN_BUILD)/reports/asap7/kn_rx/base/timing.rpt \
	    sta -no_init -exit $(RX_SYN_DIR)/sta.tcl
	@echo "synth-rx: reports in $(RX_SYN_BUILD)/reports"
