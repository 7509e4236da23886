# Receive and parser testbench, parser model and front-end test frames

BUILD_DIR ?= build
RTL_DIR ?= rtl
DV_DIR ?= dv

FE_BUILD = $(BUILD_DIR)/fe
FE_CASES = $(FE_BUILD)/cases
FE_GENERATOR = $(DV_DIR)/tests/cases/fe/gen_fe_pcaps.py
FE_MODEL_SOURCES = $(DV_DIR)/model/kn_parse_model.cpp $(DV_DIR)/fe/kn_pcap.cpp
FE_MODEL_HEADERS = $(DV_DIR)/model/kn_parse_model.h $(DV_DIR)/fe/kn_pcap.h
FE_CXXFLAGS = -std=c++17 -O2 -Wall -Wextra -I$(DV_DIR)/model -I$(DV_DIR)/fe
FE_UCODE_DIR = sw/include
FE_FEX_FILES = $(filter-out $(RTL_DIR)/fex/kn_fex.v,$(wildcard $(RTL_DIR)/fex/*.v)) $(RTL_DIR)/fex/kn_fex.v
FE_RTL = $(wildcard $(RTL_DIR)/rx/*.v $(RTL_DIR)/rx/*.f $(RTL_DIR)/fex/*.v $(RTL_DIR)/fex/*.vh \
           $(RTL_DIR)/common/*.v $(RTL_DIR)/common/*.vh $(RTL_DIR)/include/*.vh)
FE_SVA = $(wildcard $(DV_DIR)/sva/kn_rx_chk.sv $(DV_DIR)/sva/kn_pbuf_chk.sv $(DV_DIR)/sva/kn_fex_chk.sv \
           $(DV_DIR)/sva/kn_fe_bind.sv)
FE_TB_SOURCES = $(DV_DIR)/fe/kn_fe_tb.cpp $(DV_DIR)/fe/kn_fe_bench.cpp $(FE_MODEL_SOURCES)
FE_TB_HEADERS = $(DV_DIR)/fe/kn_fe_bench.h $(FE_MODEL_HEADERS) $(DV_DIR)/common/kn_ram_backdoor.h \
                  $(FE_UCODE_DIR)/kn_ucode.h

# The generator needs scapy, which Debian installs for its own interpreter
FE_PYTHON = $(firstword $(foreach python,$(PYTHON) python3 /usr/bin/python3,\
              $(shell $(python) -c 'import scapy.all' > /dev/null 2>&1 && echo $(python))) \
              missing-python3-scapy)

TEST_TARGETS += test-parse-model test-fe

.PHONY: fe-cases

fe-cases: $(FE_CASES)/generated

$(FE_CASES)/generated: $(FE_GENERATOR)
	@mkdir -p $(@D)
	$(FE_PYTHON) $(FE_GENERATOR) $(FE_CASES)
	@touch $@

# Parser model against hand-computed frames and the generator's own expectations
$(FE_BUILD)/kn_parse_model_test: $(DV_DIR)/fe/kn_parse_model_test.cpp $(FE_MODEL_SOURCES) $(FE_MODEL_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(FE_CXXFLAGS) $(DV_DIR)/fe/kn_parse_model_test.cpp $(FE_MODEL_SOURCES) -o $@

test-parse-model.build: $(FE_BUILD)/kn_parse_model_test $(FE_CASES)/generated

test-parse-model: test-parse-model.build
	$(FE_BUILD)/kn_parse_model_test $(FE_CASES)

# kn_rx, kn_pbuf and kn_fex together on Verilator. The three units are linted alone, and
# compiled as one they repeat include-file and checker warnings that lint reports already.
FE_WAIVERS = -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-VARHIDDEN

$(FE_BUILD)/obj/Vkn_fe_tb: $(DV_DIR)/fe/kn_fe_tb.sv $(FE_TB_SOURCES) $(FE_TB_HEADERS) $(FE_RTL) $(FE_SVA)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) $(FE_WAIVERS) --top-module kn_fe_tb -Mdir $(@D) -o $(@F) \
	    -F $(RTL_DIR)/rx/rx.f +incdir+$(RTL_DIR)/fex $(FE_FEX_FILES) $(KN_COMMON_SVA) $(FE_SVA) \
	    $(DV_DIR)/fe/kn_fe_tb.sv \
	    -CFLAGS -std=c++17 -CFLAGS -I$(abspath $(DV_DIR)/model) -CFLAGS -I$(abspath $(DV_DIR)/fe) \
	    -CFLAGS -I$(abspath $(FE_UCODE_DIR)) $(abspath $(FE_TB_SOURCES))

test-fe.build: $(FE_BUILD)/obj/Vkn_fe_tb $(FE_CASES)/generated

test-fe: test-fe.build
	$(FE_BUILD)/obj/Vkn_fe_tb --cases=$(FE_CASES) --known=$(DV_DIR)/known_failures.txt
