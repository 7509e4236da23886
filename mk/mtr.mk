# Meter unit

BUILD_DIR ?= build
RTL_DIR ?= rtl
DV_DIR ?= dv

MTR_BUILD = $(BUILD_DIR)/mtr
MTR_LIST = $(RTL_DIR)/mtr/mtr.f
MTR_RTL = $(wildcard $(RTL_DIR)/mtr/*.v $(RTL_DIR)/mtr/*.vh $(RTL_DIR)/mtr/*.f \
            $(RTL_DIR)/common/*.v $(RTL_DIR)/common/*.vh $(RTL_DIR)/include/*.vh)
MTR_SVA = $(DV_DIR)/sva/kn_mtr_chk.sv
MTR_SMOKE_SOURCES = $(DV_DIR)/mtr_smoke/tb_mtr_smoke.cpp
MTR_SMOKE_HEADERS = $(DV_DIR)/common/kn_ram_backdoor.h $(DV_DIR)/mtr/kn_mtr_rows.h
MTR_SYN_DIR = syn/mtr
MTR_SYN_BUILD = $(abspath $(MTR_BUILD))/syn
FLOW_HOME ?= /opt/orfs/flow
MTR_STA_LIBS = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                 OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,\
                 $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group)) \
               $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib \
               $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram_64x20.lib

LINT_TOPS += kn_mtr:$(MTR_LIST)
ELAB_TOPS += kn_mtr:$(MTR_LIST)
TEST_TARGETS += test-mtr-smoke

.PHONY: test-mtr-smoke test-mtr-smoke.build synth-mtr

# Smoke test with the bound checkers
$(MTR_BUILD)/smoke/Vkn_mtr: $(MTR_SMOKE_SOURCES) $(MTR_RTL) $(MTR_SVA) $(MTR_SMOKE_HEADERS)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) --top-module kn_mtr -Mdir $(@D) -o $(@F) \
	    -Wno-UNUSEDPARAM -F $(MTR_LIST) $(KN_COMMON_SVA) $(MTR_SVA) \
	    -CFLAGS -std=c++17 -CFLAGS -I$(abspath $(DV_DIR)/mtr) $(abspath $(MTR_SMOKE_SOURCES))

test-mtr-smoke.build: $(MTR_BUILD)/smoke/Vkn_mtr

test-mtr-smoke: test-mtr-smoke.build
	$(MTR_BUILD)/smoke/Vkn_mtr

# Synthesis of kn_mtr alone in the reference flow, then slow-corner timing of the netlist
synth-mtr:
	@mkdir -p $(MTR_SYN_BUILD)
	@echo "synth-mtr: synthesis of kn_mtr into $(MTR_SYN_BUILD)"
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath $(MTR_SYN_DIR))/config.mk \
	    KN_RTL_DIR=$(abspath $(RTL_DIR)) WORK_HOME=$(MTR_SYN_BUILD) synth
	@echo "synth-mtr: slow-corner timing of the netlist"
	KN_STA_LIBS="$(MTR_STA_LIBS)" KN_STA_NETLIST=$(MTR_SYN_BUILD)/results/asap7/kn_mtr/base/1_2_yosys.v \
	    KN_STA_SDC=$(abspath $(MTR_SYN_DIR))/constraint.sdc \
	    KN_STA_REPORT=$(MTR_SYN_BUILD)/reports/asap7/kn_mtr/base/timing.rpt \
	    sta -no_init -exit $(MTR_SYN_DIR)/sta.tcl
	@echo "synth-mtr: reports in $(MTR_SYN_BUILD)/reports"
