# Flow-state testbench (kn_dsp, kn_fsc and kn_flk together) and its reference

BUILD_DIR ?= build
RTL_DIR ?= rtl
DV_DIR ?= dv

FS_BUILD = $(BUILD_DIR)/fs
FS_CXXFLAGS = -std=c++17 -O1 -Wall -Wextra -I$(DV_DIR)/model -I$(DV_DIR)/fs -I$(DV_DIR)/sys
FS_REF_SOURCES = $(DV_DIR)/fs/kn_fs_ref.cpp $(DV_DIR)/fs/kn_fs_traffic.cpp $(DV_DIR)/model/kn_parse_model.cpp
FS_REF_HEADERS = $(DV_DIR)/fs/kn_fs_ref.h $(DV_DIR)/fs/kn_fs_traffic.h $(DV_DIR)/model/kn_parse_model.h
FS_TB_SOURCES = $(DV_DIR)/fs/kn_fs_main.cpp $(DV_DIR)/fs/kn_fs_bench.cpp $(DV_DIR)/fs/kn_fs_cases.cpp $(DV_DIR)/fs/kn_fs_cases_lookup.cpp $(DV_DIR)/fs/kn_fs_cases_cache.cpp \
                $(DV_DIR)/fs/kn_fs_cases_age.cpp $(DV_DIR)/fs/kn_fs_cases_races.cpp \
                $(DV_DIR)/fs/kn_fs_cases_partner.cpp \
                $(DV_DIR)/fs/kn_fs_cases_partner_races.cpp \
                $(DV_DIR)/fs/kn_fs_cases_integrity.cpp \
                $(DV_DIR)/fs/kn_fs_cases_dram.cpp \
                $(DV_DIR)/fs/kn_fs_cases_writes.cpp \
                $(DV_DIR)/sys/kn_sys_models.cpp $(FS_REF_SOURCES)
FS_TB_HEADERS = $(DV_DIR)/fs/kn_fs_bench.h $(DV_DIR)/fs/kn_fs_cases.h $(DV_DIR)/sys/kn_sys_models.h $(FS_REF_HEADERS)
FS_RTL = $(wildcard $(RTL_DIR)/dsp/*.v $(RTL_DIR)/dsp/*.vh $(RTL_DIR)/dsp/*.f $(RTL_DIR)/fsc/*.v \
           $(RTL_DIR)/fsc/*.vh $(RTL_DIR)/fsc/*.f $(RTL_DIR)/common/*.v $(RTL_DIR)/include/*.vh)
FS_SVA = $(wildcard $(DV_DIR)/sva/kn_dsp_chk.sv $(DV_DIR)/sva/kn_fsc_chk.sv $(DV_DIR)/sva/kn_flk_chk.sv \
           $(DV_DIR)/sva/kn_fs_bind.sv)

# The units' own file lists, or every file of their folders when a list is missing
FS_LISTS = $(foreach unit,dsp fsc,$(if $(wildcard $(RTL_DIR)/$(unit)/$(unit).f),-F $(RTL_DIR)/$(unit)/$(unit).f,\
             +incdir+$(RTL_DIR)/$(unit) $(wildcard $(RTL_DIR)/$(unit)/*.v)))

# The three units are linted alone, so repeated include-file warnings are off here. Both unit
# lists name the common modules, so they are read twice.
FS_WAIVERS = -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-VARHIDDEN -Wno-MODDUP

TEST_TARGETS += test-fs-model test-fs

.PHONY: test-fs-model test-fs-model.build test-fs test-fs.build

$(FS_BUILD)/kn_fs_ref_test: $(DV_DIR)/fs/kn_fs_ref_test.cpp $(FS_REF_SOURCES) $(FS_REF_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(FS_CXXFLAGS) $(DV_DIR)/fs/kn_fs_ref_test.cpp $(FS_REF_SOURCES) -o $@

test-fs-model.build: $(FS_BUILD)/kn_fs_ref_test

test-fs-model: test-fs-model.build
	$(FS_BUILD)/kn_fs_ref_test

$(FS_BUILD)/obj/Vkn_fs_tb: $(DV_DIR)/fs/kn_fs_tb.sv $(FS_TB_SOURCES) $(FS_TB_HEADERS) $(FS_RTL) $(FS_SVA)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) $(FS_WAIVERS) --top-module kn_fs_tb -Mdir $(@D) -o $(@F) \
	    +incdir+$(RTL_DIR)/include $(FS_LISTS) \
	    $(KN_COMMON_SVA) $(FS_SVA) $(DV_DIR)/fs/kn_fs_tb.sv \
	    -CFLAGS -std=c++17 -CFLAGS -I$(abspath $(DV_DIR)/model) -CFLAGS -I$(abspath $(DV_DIR)/fs) \
	    -CFLAGS -I$(abspath $(DV_DIR)/sys) $(abspath $(FS_TB_SOURCES))

test-fs.build: $(FS_BUILD)/obj/Vkn_fs_tb

test-fs: test-fs.build
	$(FS_BUILD)/obj/Vkn_fs_tb --known=$(DV_DIR)/known_failures.txt
