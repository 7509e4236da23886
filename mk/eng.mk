# Engine cluster

BUILD_DIR ?= build
RTL_DIR ?= rtl
DV_DIR ?= dv

ENG_BUILD = $(BUILD_DIR)/eng
ENG_LIST = $(RTL_DIR)/eng/eng.f
ENG_RTL = $(wildcard $(RTL_DIR)/eng/*.v $(RTL_DIR)/eng/*.vh $(RTL_DIR)/eng/*.f \
            $(RTL_DIR)/common/*.v $(RTL_DIR)/common/*.vh $(RTL_DIR)/include/*.vh)
ENG_SMOKE_SOURCES = $(DV_DIR)/eng_smoke/tb_eng_smoke.cpp
CLUSTER_SMOKE_SOURCES = $(DV_DIR)/eng_smoke/tb_cluster_smoke.cpp
ENG_SMOKE_HEADERS = $(DV_DIR)/eng_smoke/kn_asm.h $(DV_DIR)/common/kn_ram_backdoor.h
ENG_SYN_DIR = syn/eng
ENG_SYN_BUILD = $(abspath $(BUILD_DIR))/syn_eng
FLOW_HOME ?= /opt/orfs/flow
ENG_STA_LIBS = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                 OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,\
                 $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group)) \
               $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib

LINT_TOPS += kn_eng:$(ENG_LIST)
LINT_TOPS += kn_cluster:$(ENG_LIST)
ELAB_TOPS += kn_eng:$(ENG_LIST)
ELAB_TOPS += kn_cluster:$(ENG_LIST)
TEST_TARGETS += test-eng-smoke test-cluster-smoke

.PHONY: synth-eng

# Every module includes the whole localparam set and uses a few of them
ENG_WAIVERS = -Wno-UNUSEDPARAM

# Hand-assembled smoke test of one engine with its bound checker
$(ENG_BUILD)/smoke/Vkn_eng: $(ENG_SMOKE_SOURCES) $(ENG_SMOKE_HEADERS) $(ENG_RTL) $(DV_DIR)/sva/kn_eng_chk.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) $(ENG_WAIVERS) --top-module kn_eng -Mdir $(@D) -o $(@F) \
	    -F $(ENG_LIST) $(KN_COMMON_SVA) $(DV_DIR)/sva/kn_eng_chk.sv \
	    -CFLAGS -std=c++17 -CFLAGS -I$(abspath $(DV_DIR)/eng_smoke) $(abspath $(ENG_SMOKE_SOURCES))

test-eng-smoke.build: $(ENG_BUILD)/smoke/Vkn_eng

test-eng-smoke: test-eng-smoke.build
	$(ENG_BUILD)/smoke/Vkn_eng

# Cluster smoke test with both checkers
$(ENG_BUILD)/cluster/Vkn_cluster: $(CLUSTER_SMOKE_SOURCES) $(ENG_SMOKE_HEADERS) $(ENG_RTL) \
    $(DV_DIR)/sva/kn_eng_chk.sv $(DV_DIR)/sva/kn_cluster_chk.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) $(ENG_WAIVERS) --top-module kn_cluster -Mdir $(@D) -o $(@F) \
	    -F $(ENG_LIST) $(KN_COMMON_SVA) $(DV_DIR)/sva/kn_eng_chk.sv $(DV_DIR)/sva/kn_cluster_chk.sv \
	    -CFLAGS -std=c++17 -CFLAGS -I$(abspath $(DV_DIR)/eng_smoke) $(abspath $(CLUSTER_SMOKE_SOURCES))

test-cluster-smoke.build: $(ENG_BUILD)/cluster/Vkn_cluster

test-cluster-smoke: test-cluster-smoke.build
	$(ENG_BUILD)/cluster/Vkn_cluster

# Synthesis of kn_eng alone in the reference flow
synth-eng:
	@mkdir -p $(ENG_SYN_BUILD)
	@echo "synth-eng: synthesis of kn_eng into $(ENG_SYN_BUILD)"
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath $(ENG_SYN_DIR))/config.mk \
	    KN_RTL_DIR=$(abspath $(RTL_DIR)) WORK_HOME=$(ENG_SYN_BUILD) synth
	@echo "synth-eng: slow-corner timing of the netlist"
	KN_STA_LIBS="$(ENG_STA_LIBS)" KN_STA_NETLIST=$(ENG_SYN_BUILD)/results/asap7/kn_eng/base/1_2_yosys.v \
	    KN_STA_SDC=$(abspath $(ENG_SYN_DIR))/constraint.sdc \
	    KN_STA_REPORT=$(ENG_SYN_BUILD)/reports/asap7/kn_eng/base/timing.rpt \
	    sta -no_init -exit $(ENG_SYN_DIR)/sta.tcl
	@echo "synth-eng: reports in $(ENG_SYN_BUILD)/reports"
