# System testbench, reference model and system traffic

BUILD_DIR ?= build
RTL_DIR ?= rtl
DV_DIR ?= dv
VERILATOR ?= verilator

SYS_BUILD = $(BUILD_DIR)/sys
SYS_CASES = $(SYS_BUILD)/cases
SYS_GENERATOR = $(DV_DIR)/tests/cases/sys/gen_sys_traffic.py
SYS_APPS = ipv4_fwd srtcm firewall
SYS_FW_IMAGES = $(foreach app,$(SYS_APPS),$(addprefix $(BUILD_DIR)/fw/$(app),.imem.bin .dmem.bin .dispatch.bin))
SYS_INCLUDES = -I$(DV_DIR)/sys -I$(DV_DIR)/model -I$(DV_DIR)/iss -I$(DV_DIR)/fe -Isw/include
SYS_CXXFLAGS = -std=c++17 -O2 -Wall -Wextra $(SYS_INCLUDES)

# The editor model and the parser model both define kn::ones_sum, so the editor's copy is
# renamed where it is compiled
SYS_EDIT_RENAME = -Dones_sum=kn_edit_ones_sum

SYS_MODEL_SOURCES = $(DV_DIR)/model/kn_ref_model.cpp $(DV_DIR)/model/kn_parse_model.cpp \
    $(DV_DIR)/model/kn_mtr_model.cpp $(DV_DIR)/iss/kn_native.cpp $(DV_DIR)/iss/kn_iss.cpp \
    $(DV_DIR)/iss/kn_traffic.cpp $(DV_DIR)/iss/kn_image.cpp $(DV_DIR)/fe/kn_pcap.cpp \
    $(DV_DIR)/sys/kn_sys_models.cpp $(DV_DIR)/sys/kn_scoreboard.cpp $(DV_DIR)/sys/kn_bringup.cpp
SYS_MODEL_SOURCES += $(DV_DIR)/model/kn_ref_age.cpp
SYS_EDIT_SOURCES = $(DV_DIR)/model/kn_edit_model.cpp $(DV_DIR)/sys/kn_ref_edit.cpp
SYS_HEADERS = $(wildcard $(DV_DIR)/sys/*.h $(DV_DIR)/model/*.h $(DV_DIR)/iss/*.h $(DV_DIR)/fe/kn_pcap.h \
    sw/include/*.h fw/include/*.h)
SYS_OBJECTS = $(addprefix $(SYS_BUILD)/obj/,$(notdir $(SYS_MODEL_SOURCES:.cpp=.o) $(SYS_EDIT_SOURCES:.cpp=.o))) \
    $(addprefix $(SYS_BUILD)/native/,$(addsuffix .o,$(SYS_APPS)))

# The generator needs scapy, which Debian installs for its own interpreter
SYS_PYTHON = $(firstword $(foreach python,$(PYTHON) python3 /usr/bin/python3,\
               $(shell $(python) -c 'import scapy.all' > /dev/null 2>&1 && echo $(python))) \
               missing-python3-scapy)

TEST_TARGETS += test-sysmodel test-sys

.PHONY: sys-cases sys-cases-large test-sysmodel test-sysmodel.build test-sys test-sys.build \
    test-sys-targets test-sys-targets.build

sys-cases: $(SYS_CASES)/generated
sys-cases-large: $(SYS_CASES)/generated-large

$(SYS_CASES)/generated: $(SYS_GENERATOR)
	@mkdir -p $(@D)
	$(SYS_PYTHON) $(SYS_GENERATOR) $(SYS_CASES)
	@touch $@

$(SYS_CASES)/generated-large: $(SYS_GENERATOR)
	@mkdir -p $(@D)
	$(SYS_PYTHON) $(SYS_GENERATOR) --large $(SYS_CASES)
	@touch $@ $(SYS_CASES)/generated

# Objects of the models and the port models
$(SYS_BUILD)/obj/%.o: $(DV_DIR)/model/%.cpp $(SYS_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(SYS_CXXFLAGS) $(if $(filter kn_edit_model,$*),$(SYS_EDIT_RENAME)) -c $< -o $@

$(SYS_BUILD)/obj/%.o: $(DV_DIR)/iss/%.cpp $(SYS_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(SYS_CXXFLAGS) -c $< -o $@

$(SYS_BUILD)/obj/%.o: $(DV_DIR)/fe/%.cpp $(SYS_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(SYS_CXXFLAGS) -c $< -o $@

$(SYS_BUILD)/obj/%.o: $(DV_DIR)/sys/%.cpp $(SYS_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(SYS_CXXFLAGS) $(if $(filter kn_ref_edit,$*),$(SYS_EDIT_RENAME)) -c $< -o $@

# Native build of the applications for the reference model
$(SYS_BUILD)/native/%.o: fw/apps/%.c $(wildcard fw/include/*.h)
	@mkdir -p $(@D)
	$(CC) -std=c11 -O2 -Wall -Wextra -Werror -Ifw/include -Dkn_dispatch_table=kn_dispatch_$* -c $< -o $@

# Self-test of the model, scoreboard and port models, and a compile of the testbench against
# a shell with the ports of kn_top
$(SYS_BUILD)/test_sysmodel: $(DV_DIR)/sys/test_sysmodel.cpp $(SYS_OBJECTS)
	$(CXX) $(SYS_CXXFLAGS) $^ -o $@

# Testbench sources. A case family kept in its own file adds a line here and registers its cases
# with kn::systb::ExtraRunAdder.
SYS_TB_SOURCES = $(DV_DIR)/sys/tb_sys.cpp
SYS_TB_SOURCES += $(DV_DIR)/sys/kn_sys_bench.cpp
SYS_TB_SOURCES += $(DV_DIR)/sys/kn_sys_host.cpp
SYS_TB_SOURCES += $(DV_DIR)/sys/kn_sys_perf.cpp
SYS_TB_SOURCES += $(DV_DIR)/sys/kn_sys_trace.cpp
SYS_TB_SOURCES += $(DV_DIR)/sys/kn_sys_age.cpp
SYS_TB_SOURCES += $(DV_DIR)/sys/kn_sys_nat.cpp
SYS_TB_HEADERS = $(DV_DIR)/sys/kn_sys_bench.h $(DV_DIR)/sys/kn_sys_perf.h

SYS_TB_FLAGS = -Wno-fatal -CFLAGS -std=c++17 -CFLAGS -O1 \
    $(foreach dir,sys model iss fe common,-CFLAGS -I$(abspath $(DV_DIR)/$(dir))) -CFLAGS -I$(abspath sw/include) \
    -LDFLAGS "$(abspath $(SYS_OBJECTS))"

$(SYS_BUILD)/shell/Vkn_top: $(SYS_TB_SOURCES) $(SYS_TB_HEADERS) $(DV_DIR)/sys/kn_top_shell.v $(SYS_OBJECTS)
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) --cc --exe --build -j $(KN_BUILD_JOBS) --prefix Vkn_top --top-module kn_top_shell \
	    -Mdir $(@D) -o $(@F) $(SYS_TB_FLAGS) $(DV_DIR)/sys/kn_top_shell.v $(abspath $(SYS_TB_SOURCES))

test-sysmodel.build: $(SYS_BUILD)/test_sysmodel $(SYS_BUILD)/shell/Vkn_top $(SYS_CASES)/generated

test-sysmodel: test-sysmodel.build
	$(SYS_BUILD)/test_sysmodel $(SYS_CASES)

# The whole block. Its list is rtl/kn_top.f when the top level exists; until then the target
# fails, because a check that cannot run fails.
SYS_TOP_LIST = $(RTL_DIR)/kn_top.f
SYS_RTL = $(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/*.f $(RTL_DIR)/*/*.v $(RTL_DIR)/*/*.vh $(RTL_DIR)/include/*.vh)
SYS_SVA = $(wildcard $(DV_DIR)/sva/*.sv)

# Unit checkers bind themselves by module name, so only those whose module is in the top list
# are compiled. The common checkers come in through their own list.
SYS_TOP_FILES = $(notdir $(shell cat $(SYS_TOP_LIST) 2>/dev/null))
SYS_COMMON_CHECKERS = $(addprefix $(DV_DIR)/sva/,$(shell cat $(DV_DIR)/sva/common_sva.f 2>/dev/null))
SYS_UNIT_CHECKERS = $(foreach checker,$(filter-out $(SYS_COMMON_CHECKERS),$(wildcard $(DV_DIR)/sva/kn_*_chk.sv)),\
    $(if $(filter $(patsubst %_chk.sv,%.v,$(notdir $(checker))),$(SYS_TOP_FILES)),$(checker)))
SYS_CHECKERS = $(KN_COMMON_SVA) $(SYS_UNIT_CHECKERS) $(DV_DIR)/sva/kn_top_bind.sv

# Occupancy and stage probe, read by the target reports
SYS_CHECKERS += $(DV_DIR)/sva/kn_sys_perf_probe.sv

$(SYS_BUILD)/obj_top/Vkn_top: $(SYS_TB_SOURCES) $(SYS_TB_HEADERS) $(SYS_OBJECTS) $(SYS_RTL) $(SYS_SVA)
	@if [ ! -f $(RTL_DIR)/kn_top.v ] || [ ! -f $(SYS_TOP_LIST) ]; then \
	  echo "test-sys: $(RTL_DIR)/kn_top.v or $(SYS_TOP_LIST) does not exist, so the system test cannot run"; \
	  echo "0 passed, 1 failed"; exit 1; fi
	@mkdir -p $(@D)
	@rm -f $@
	$(VERILATOR) $(KN_VERILATOR_FLAGS) -Wno-UNUSEDPARAM --top-module kn_top -Mdir $(@D) -o $(@F) \
	    -F $(SYS_TOP_LIST) $(SYS_CHECKERS) $(KN_LINT_WAIVERS) $(SYS_TB_FLAGS) \
	    $(abspath $(SYS_TB_SOURCES))

test-sys.build: $(SYS_BUILD)/obj_top/Vkn_top $(SYS_FW_IMAGES) $(SYS_CASES)/generated

# Cases whose input checksums are all good, so tshark must find the transmitted ones good too
SYS_CLEAN_CASES = fwd_clean fwd_backpressure srtcm_clean srtcm_aware fw_tcp fw_tcp_backpressure \
    fw_lookup_error fw_inject table_full
SYS_CLEAN_TARGETS = target_b target_c_hits target_c_mixed target_c_spread target_a
SYS_KNOWN = --known=$(DV_DIR)/known_failures.txt

# Every case without a target, each in its own process
test-sys: test-sys.build
	$(SYS_BUILD)/obj_top/Vkn_top --cases $(SYS_CASES) --fw $(BUILD_DIR)/fw --out $(SYS_BUILD)/run $(SYS_KNOWN)
	sh $(DV_DIR)/sys/check_checksums.sh $(foreach case,$(SYS_CLEAN_CASES),$(SYS_BUILD)/run/$(case).mac.pcap)

# Targets (a), (b) and (c), outside the regular test list because (a) alone runs 210,000 frames
test-sys-targets.build: $(SYS_BUILD)/obj_top/Vkn_top $(SYS_FW_IMAGES) $(SYS_CASES)/generated-large

test-sys-targets: test-sys-targets.build
	$(SYS_BUILD)/obj_top/Vkn_top --cases $(SYS_CASES) --fw $(BUILD_DIR)/fw --out $(SYS_BUILD)/run --targets \
	    $(SYS_KNOWN)
	sh $(DV_DIR)/sys/check_checksums.sh $(foreach case,$(SYS_CLEAN_TARGETS),$(SYS_BUILD)/run/$(case).mac.pcap)

# Recovery cases: their frame pools, their firmware and the target (d) runs
SYS_TB_SOURCES += $(DV_DIR)/sys/kn_sys_recovery.cpp
SYS_TB_HEADERS += $(DV_DIR)/sys/kn_sys_recovery.h $(DV_DIR)/common/kn_ram_backdoor.h
SYS_OBJECTS += $(SYS_BUILD)/native/recovery_fw.o
SYS_RECOVERY_GENERATOR = $(DV_DIR)/tests/cases/sys/gen_recovery_traffic.py
SYS_RECOVERY_FW = $(DV_DIR)/tests/cases/sys/recovery_fw.c
SYS_RECOVERY_FW_DIR = $(BUILD_DIR)/fw/recovery
SYS_RECOVERY_IMAGES = $(addprefix $(SYS_RECOVERY_FW_DIR)/srtcm,.imem.bin .dmem.bin .dispatch.bin)
SYS_RECOVERY_TARGETS = target_d_watchdog target_d_ecc_corrected target_d_ecc_uncorrected target_d_parity \
    target_d_dram_read target_d_dram_write

.PHONY: test-sys-recovery-targets

$(SYS_CASES)/generated-recovery: $(SYS_RECOVERY_GENERATOR)
	@mkdir -p $(@D)
	$(SYS_PYTHON) $(SYS_RECOVERY_GENERATOR) $(SYS_CASES)
	@touch $@

$(SYS_BUILD)/native/recovery_fw.o: $(SYS_RECOVERY_FW) $(wildcard fw/include/*.h)
	@mkdir -p $(@D)
	$(CC) -std=c11 -O2 -Wall -Wextra -Werror -Ifw/include -Dkn_dispatch_table=kn_dispatch_recovery -c $< -o $@

# Bring-up loads the image named after the case's application and configures the meters of
# srtcm cases, so the recovery firmware is built under that name in its own folder. The
# memory images come from the pattern rules of the firmware build.
$(SYS_RECOVERY_FW_DIR)/srtcm.elf: $(SYS_RECOVERY_FW) fw/crt0.S fw/kn_fw.ld $(wildcard fw/include/*.h)
	@mkdir -p $(@D)
	$(FW_CC) $(FW_CFLAGS) $(FW_LDFLAGS) fw/crt0.S $< -o $@.$$$$ && mv -f $@.$$$$ $@

test-sys.build test-sys-targets.build: $(SYS_CASES)/generated-recovery $(SYS_RECOVERY_IMAGES)

# Recovery cases whose outputs all carry good checksums (the TTL 7 outputs are edited)
SYS_CLEAN_CASES += rec_dram_read_error rec_evict_in_flight rec_bucket_full rec_two_outputs_backpressure

# The lists above were expanded into the testbench rules before these lines, so the new
# sources and the native firmware are named again here
$(SYS_BUILD)/obj_top/Vkn_top $(SYS_BUILD)/shell/Vkn_top: $(DV_DIR)/sys/kn_sys_recovery.cpp \
    $(DV_DIR)/sys/kn_sys_recovery.h $(DV_DIR)/common/kn_ram_backdoor.h $(SYS_BUILD)/native/recovery_fw.o

# Target (d), one process per error kind, outside the regular test list
test-sys-recovery-targets: test-sys.build
	@status=0; for case in $(SYS_RECOVERY_TARGETS); do \
	  $(SYS_BUILD)/obj_top/Vkn_top --cases $(SYS_CASES) --fw $(BUILD_DIR)/fw --out $(SYS_BUILD)/run --targets \
	    --case $$case $(SYS_KNOWN) || status=1; done; exit $$status

# Commit-trace probe, bound into kn_cluster for the ISS check of every case
SYS_CHECKERS += $(DV_DIR)/sva/kn_trace_bind.sv

# Translated-flow traffic, a pcap and a step file per case
$(SYS_CASES)/generated-nat: $(DV_DIR)/tests/cases/sys/gen_nat_traffic.py $(SYS_GENERATOR)
	$(SYS_PYTHON) $< $(SYS_CASES) && touch $@
test-sys.build test-sysmodel.build: $(SYS_CASES)/generated-nat

# Data-integrity cases and their test program, built like the recovery firmware
SYS_TB_SOURCES += $(DV_DIR)/sys/kn_sys_integrity.cpp
SYS_OBJECTS += $(SYS_BUILD)/native/integrity_fw.o
SYS_INTEGRITY_FW = $(DV_DIR)/tests/cases/sys/integrity_fw.c
SYS_INTEGRITY_FW_DIR = $(BUILD_DIR)/fw/integrity
SYS_INTEGRITY_IMAGES = $(addprefix $(SYS_INTEGRITY_FW_DIR)/srtcm,.imem.bin .dmem.bin .dispatch.bin)

$(SYS_BUILD)/native/integrity_fw.o: $(SYS_INTEGRITY_FW) $(wildcard fw/include/*.h)
	@mkdir -p $(@D)
	$(CC) -std=c11 -O2 -Wall -Wextra -Werror -Ifw/include -Dkn_dispatch_table=kn_dispatch_integrity -c $< -o $@

$(SYS_INTEGRITY_FW_DIR)/srtcm.elf: $(SYS_INTEGRITY_FW) fw/crt0.S fw/kn_fw.ld $(wildcard fw/include/*.h)
	@mkdir -p $(@D)
	$(FW_CC) $(FW_CFLAGS) $(FW_LDFLAGS) fw/crt0.S $< -o $@.$$$$ && mv -f $@.$$$$ $@

test-sys.build test-sys-targets.build: $(SYS_INTEGRITY_IMAGES)
$(SYS_BUILD)/obj_top/Vkn_top $(SYS_BUILD)/shell/Vkn_top: $(DV_DIR)/sys/kn_sys_integrity.cpp \
    $(SYS_BUILD)/native/integrity_fw.o
$(SYS_BUILD)/test_sysmodel: $(SYS_BUILD)/native/integrity_fw.o

# Lock handoff stress cases, on the recovery harness, and their translated-flow traffic
SYS_TB_SOURCES += $(DV_DIR)/sys/kn_sys_lock_stress.cpp $(DV_DIR)/sys/kn_sys_lock_pairs.cpp
$(SYS_BUILD)/obj_top/Vkn_top $(SYS_BUILD)/shell/Vkn_top: $(DV_DIR)/sys/kn_sys_lock_stress.cpp \
    $(DV_DIR)/sys/kn_sys_lock_pairs.cpp

$(SYS_CASES)/generated-lock: $(DV_DIR)/tests/cases/sys/gen_lock_traffic.py $(DV_DIR)/tests/cases/sys/gen_nat_traffic.py \
    $(SYS_GENERATOR)
	$(SYS_PYTHON) $< $(SYS_CASES) && touch $@
test-sys.build test-sysmodel.build: $(SYS_CASES)/generated-lock

# Both test programs include the shared parts of the flow counter
$(SYS_BUILD)/native/recovery_fw.o $(SYS_RECOVERY_FW_DIR)/srtcm.elf $(SYS_BUILD)/native/integrity_fw.o \
    $(SYS_INTEGRITY_FW_DIR)/srtcm.elf: $(DV_DIR)/tests/cases/sys/flow_count_fw.h

# Receive limit and parser field cases, their test program and their traffic
SYS_TB_SOURCES += $(DV_DIR)/sys/kn_sys_frames.cpp
SYS_OBJECTS += $(SYS_BUILD)/native/frames_fw.o
SYS_FRAMES_FW = $(DV_DIR)/tests/cases/sys/frames_fw.c
SYS_FRAMES_IMAGES = $(addprefix $(BUILD_DIR)/fw/frames/frames,.imem.bin .dmem.bin .dispatch.bin)

$(SYS_BUILD)/native/frames_fw.o: $(SYS_FRAMES_FW) $(wildcard fw/include/*.h)
	@mkdir -p $(@D)
	$(CC) -std=c11 -O2 -Wall -Wextra -Werror -Ifw/include -Dkn_dispatch_table=kn_dispatch_frames -c $< -o $@

$(BUILD_DIR)/fw/frames/frames.elf: $(SYS_FRAMES_FW) fw/crt0.S fw/kn_fw.ld $(wildcard fw/include/*.h)
	@mkdir -p $(@D)
	$(FW_CC) $(FW_CFLAGS) $(FW_LDFLAGS) fw/crt0.S $< -o $@.$$$$ && mv -f $@.$$$$ $@

$(SYS_CASES)/generated-frames: $(DV_DIR)/tests/cases/sys/gen_frames_traffic.py $(SYS_GENERATOR)
	@mkdir -p $(@D)
	$(SYS_PYTHON) $< $(SYS_CASES) && touch $@

test-sys.build test-sysmodel.build: $(SYS_CASES)/generated-frames $(SYS_FRAMES_IMAGES)
$(SYS_BUILD)/obj_top/Vkn_top $(SYS_BUILD)/shell/Vkn_top: $(DV_DIR)/sys/kn_sys_frames.cpp $(SYS_BUILD)/native/frames_fw.o
$(SYS_BUILD)/test_sysmodel: $(SYS_BUILD)/native/frames_fw.o

# DRAM slave cases, on the recovery harness, and their pool of further flows
SYS_TB_SOURCES += $(DV_DIR)/sys/kn_sys_dram.cpp
$(SYS_BUILD)/obj_top/Vkn_top $(SYS_BUILD)/shell/Vkn_top: $(DV_DIR)/sys/kn_sys_dram.cpp

$(SYS_CASES)/generated-dram: $(DV_DIR)/tests/cases/sys/gen_dram_traffic.py $(SYS_RECOVERY_GENERATOR)
	$(SYS_PYTHON) $< $(SYS_CASES) && touch $@
test-sys.build test-sysmodel.build: $(SYS_CASES)/generated-dram

# Auto-insert and ready-list cases, on the recovery harness, and their traffic
SYS_TB_SOURCES += $(DV_DIR)/sys/kn_sys_dispatch.cpp
$(SYS_BUILD)/obj_top/Vkn_top $(SYS_BUILD)/shell/Vkn_top: $(DV_DIR)/sys/kn_sys_dispatch.cpp

$(SYS_CASES)/generated-dispatch: $(DV_DIR)/tests/cases/sys/gen_dispatch_traffic.py $(SYS_GENERATOR)
	$(SYS_PYTHON) $< $(SYS_CASES) && touch $@
test-sys.build test-sysmodel.build: $(SYS_CASES)/generated-dispatch
