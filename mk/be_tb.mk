# Meter and back-end testbenches and their reference models

MTR_TB_BUILD = $(BUILD_DIR)/mtr_tb
BE_BUILD = $(BUILD_DIR)/be
BE_CASES = $(BE_BUILD)/cases
BE_GENERATOR = $(DV_DIR)/tests/cases/be/gen_be_frames.py
BE_CXXFLAGS = -std=c++17 -O2 -Wall -Wextra -I$(DV_DIR)/model -I$(DV_DIR)/be

# The generator needs scapy, which Debian installs for its own interpreter
BE_PYTHON = $(firstword $(foreach python,$(PYTHON) python3 /usr/bin/python3,\
              $(shell $(python) -c 'import scapy.all' > /dev/null 2>&1 && echo $(python))) \
              missing-python3-scapy)

# RTL warnings belong to the lint target, so testbench builds keep them in a log
BE_TB_WAIVERS = -Wno-fatal

MTR_TB_MODEL = $(DV_DIR)/model/kn_mtr_model.cpp $(DV_DIR)/model/kn_mtr_model.h
BE_EDIT_MODEL = $(DV_DIR)/model/kn_edit_model.cpp $(DV_DIR)/model/kn_edit_model.h

TEST_TARGETS += test-models-be test-mtr test-be

.PHONY: test-models-be test-models-be.build test-mtr test-mtr.build test-be test-be.build be-cases

# Scapy edit cases
be-cases: $(BE_CASES)/edit_cases.txt

$(BE_CASES)/edit_cases.txt: $(BE_GENERATOR)
	@mkdir -p $(@D)
	$(BE_PYTHON) $(BE_GENERATOR) $(@D)

# Models alone
$(BE_BUILD)/models/kn_mtr_model_test: $(DV_DIR)/mtr/kn_mtr_model_test.cpp $(MTR_TB_MODEL)
	@mkdir -p $(@D)
	$(CXX) $(BE_CXXFLAGS) $< $(DV_DIR)/model/kn_mtr_model.cpp -o $@

$(BE_BUILD)/models/kn_edit_model_test: $(DV_DIR)/be/kn_edit_model_test.cpp $(DV_DIR)/be/kn_edit_cases.h $(BE_EDIT_MODEL)
	@mkdir -p $(@D)
	$(CXX) $(BE_CXXFLAGS) $< $(DV_DIR)/model/kn_edit_model.cpp -o $@

test-models-be.build: $(BE_BUILD)/models/kn_mtr_model_test $(BE_BUILD)/models/kn_edit_model_test \
    $(BE_CASES)/edit_cases.txt

test-models-be: test-models-be.build
	@$(BE_BUILD)/models/kn_mtr_model_test > $(BE_BUILD)/models/mtr.log; echo $$? > $(BE_BUILD)/models/mtr.rc; \
	cat $(BE_BUILD)/models/mtr.log; \
	$(BE_BUILD)/models/kn_edit_model_test $(BE_CASES)/edit_cases.txt > $(BE_BUILD)/models/edit.log; \
	echo $$? > $(BE_BUILD)/models/edit.rc; cat $(BE_BUILD)/models/edit.log; \
	cat $(BE_BUILD)/models/mtr.log $(BE_BUILD)/models/edit.log | \
	  awk '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	       END {if (n != 2) f++; printf "%d passed, %d failed\n", p, f; exit f > 0}' && \
	[ "$$(cat $(BE_BUILD)/models/mtr.rc $(BE_BUILD)/models/edit.rc)" = "$$(printf '0\n0')" ]

# Meter unit on Verilator
MTR_TB_RTL = $(wildcard $(RTL_DIR)/mtr/*.v $(RTL_DIR)/mtr/*.vh $(RTL_DIR)/mtr/*.f $(RTL_DIR)/common/*.v \
    $(RTL_DIR)/common/*.vh $(RTL_DIR)/include/*.vh)
MTR_TB_SVA = $(wildcard $(DV_DIR)/sva/kn_mtr_chk.sv)
MTR_TB_SOURCES = $(DV_DIR)/mtr/kn_mtr_bench.cpp $(DV_DIR)/model/kn_mtr_model.cpp

$(MTR_TB_BUILD)/obj/Vkn_mtr_tb: $(DV_DIR)/mtr/kn_mtr_tb.sv $(MTR_TB_SOURCES) $(MTR_TB_MODEL) $(MTR_TB_RTL) $(MTR_TB_SVA) \
    $(DV_DIR)/common/kn_ram_backdoor.h
	@mkdir -p $(@D)
	@echo "verilating kn_mtr testbench, log in $(@D)/verilator.log"
	@$(VERILATOR) $(KN_VERILATOR_FLAGS) $(BE_TB_WAIVERS) --top-module kn_mtr_tb -Mdir $(@D) -o $(@F) \
	    -F $(RTL_DIR)/mtr/mtr.f $(KN_COMMON_SVA) $(MTR_TB_SVA) $(DV_DIR)/mtr/kn_mtr_tb.sv \
	    -CFLAGS -std=c++17 -CFLAGS -I$(abspath $(DV_DIR)/model) $(abspath $(MTR_TB_SOURCES)) \
	    > $(@D)/verilator.log 2>&1 || { grep -E '%Error' $(@D)/verilator.log | head -20; exit 1; }

test-mtr.build: $(MTR_TB_BUILD)/obj/Vkn_mtr_tb

test-mtr: test-mtr.build
	$(MTR_TB_BUILD)/obj/Vkn_mtr_tb

# Receive, buffer, order restorer, editor and transmit on Verilator
BE_RTL = $(wildcard $(RTL_DIR)/ord/*.v $(RTL_DIR)/ord/*.vh $(RTL_DIR)/ord/*.f $(RTL_DIR)/rx/*.v $(RTL_DIR)/rx/*.f \
    $(RTL_DIR)/common/*.v $(RTL_DIR)/common/*.vh $(RTL_DIR)/include/*.vh)
BE_SVA = $(wildcard $(DV_DIR)/sva/kn_rx_chk.sv $(DV_DIR)/sva/kn_pbuf_chk.sv $(DV_DIR)/sva/kn_ord_chk.sv \
    $(DV_DIR)/sva/kn_fmo_chk.sv $(DV_DIR)/sva/kn_tx_chk.sv)
BE_TB_SOURCES = $(DV_DIR)/be/kn_be_bench.cpp $(DV_DIR)/be/kn_be_frames.cpp $(DV_DIR)/model/kn_edit_model.cpp
BE_TB_HEADERS = $(DV_DIR)/be/kn_be_frames.h $(DV_DIR)/be/kn_edit_cases.h $(DV_DIR)/model/kn_edit_model.h \
    $(DV_DIR)/common/kn_ram_backdoor.h

$(BE_BUILD)/obj/Vkn_be_tb: $(DV_DIR)/be/kn_be_tb.sv $(BE_TB_SOURCES) $(BE_TB_HEADERS) $(BE_RTL) $(BE_SVA)
	@mkdir -p $(@D)
	@echo "verilating back-end testbench, log in $(@D)/verilator.log"
	@$(VERILATOR) $(KN_VERILATOR_FLAGS) $(BE_TB_WAIVERS) --top-module kn_be_tb -Mdir $(@D) -o $(@F) \
	    -F $(RTL_DIR)/rx/rx.f -F $(RTL_DIR)/ord/ord.f $(KN_COMMON_SVA) $(BE_SVA) $(DV_DIR)/be/kn_be_tb.sv \
	    -CFLAGS -std=c++17 -CFLAGS -I$(abspath $(DV_DIR)/model) -CFLAGS -I$(abspath $(DV_DIR)/be) \
	    $(abspath $(BE_TB_SOURCES)) > $(@D)/verilator.log 2>&1 || { grep -E '%Error' $(@D)/verilator.log | head -20; exit 1; }

test-be.build: $(BE_BUILD)/obj/Vkn_be_tb $(BE_CASES)/edit_cases.txt

# tshark must be there, because a check that cannot run fails
test-be: test-be.build
	$(BE_BUILD)/obj/Vkn_be_tb --out=$(BE_BUILD) --cases=$(BE_CASES)/edit_cases.txt
