# Engine testbench, instruction-set simulator and directed engine cases

BUILD_DIR ?= build
RTL_DIR ?= rtl
DV_DIR ?= dv
VERILATOR ?= verilator

ENGTB_BUILD = $(BUILD_DIR)/engtb
ENGTB_CASES = $(ENGTB_BUILD)/cases
ENGTB_CASE_SOURCES = $(wildcard $(DV_DIR)/tests/cases/eng/*.S)
ENGTB_CASE_NAMES = $(basename $(notdir $(ENGTB_CASE_SOURCES)))
ENGTB_CASE_IMAGES = $(foreach case,$(ENGTB_CASE_NAMES),$(addprefix $(ENGTB_CASES)/$(case),\
                      .imem.bin .dmem.bin .expect.bin))
ENGTB_APPS = ipv4_fwd srtcm firewall
ENGTB_FW_IMAGES = $(foreach app,$(ENGTB_APPS),$(addprefix $(BUILD_DIR)/fw/$(app),\
                    .imem.bin .dmem.bin .dispatch.bin))
ENGTB_ISS_SOURCES = $(addprefix $(DV_DIR)/iss/,kn_iss.cpp kn_image.cpp kn_traffic.cpp \
                      kn_random_program.cpp)
ENGTB_ISS_HEADERS = $(wildcard $(DV_DIR)/iss/*.h)
ENGTB_NATIVE_OBJECTS = $(addprefix $(ENGTB_BUILD)/native/,$(addsuffix .o,$(ENGTB_APPS)))
ENGTB_CXXFLAGS = -std=c++17 -O2 -Wall -Wextra -I$(DV_DIR)/iss
ENGTB_RTL = $(wildcard $(RTL_DIR)/eng/*.v $(RTL_DIR)/eng/*.vh $(RTL_DIR)/eng/*.f \
              $(RTL_DIR)/common/*.v $(RTL_DIR)/include/*.vh)
ENGTB_SVA = $(wildcard $(DV_DIR)/sva/kn_eng*.sv)

TEST_TARGETS += test-iss test-eng

# test-iss and test-eng can build in parallel make processes and share the case images, so each
# image is written under a private name and renamed into place.

.PHONY: engtb-cases
.PRECIOUS: $(ENGTB_CASES)/%.elf

engtb-cases: $(ENGTB_CASE_IMAGES)

# Directed cases for the engine, linked like firmware
$(ENGTB_CASES)/%.elf: $(DV_DIR)/tests/cases/eng/%.S $(DV_DIR)/tests/cases/eng/kn_test.h fw/kn_fw.ld
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc -march=rv32im -mabi=ilp32 -nostdlib -Wl,-T,fw/kn_fw.ld \
	    -Wl,--entry=_start -Wl,--no-warn-rwx-segments -I$(DV_DIR)/tests/cases/eng $< -o $@.$$$$ && \
	    mv -f $@.$$$$ $@

$(ENGTB_CASES)/%.imem.bin: $(ENGTB_CASES)/%.elf
	$(RISCV_PREFIX)objcopy -O binary -j .text $< $@.$$$$ && mv -f $@.$$$$ $@

$(ENGTB_CASES)/%.dmem.bin: $(ENGTB_CASES)/%.elf
	$(RISCV_PREFIX)objcopy -O binary -j .dmem $< $@.$$$$ && mv -f $@.$$$$ $@

$(ENGTB_CASES)/%.expect.bin: $(ENGTB_CASES)/%.elf
	$(RISCV_PREFIX)objcopy -O binary -j .kn_expect $< $@.$$$$ && mv -f $@.$$$$ $@

# Native build of the applications for the reference runs
$(ENGTB_BUILD)/native/%.o: fw/apps/%.c $(wildcard fw/include/*.h)
	@mkdir -p $(@D)
	$(CC) -std=c11 -O2 -Wall -Wextra -Werror -Ifw/include -Dkn_dispatch_table=kn_dispatch_$* -c $< -o $@

$(ENGTB_BUILD)/test_iss: $(DV_DIR)/iss/test_iss.cpp $(DV_DIR)/iss/kn_native.cpp $(ENGTB_ISS_SOURCES) \
                         $(ENGTB_ISS_HEADERS) $(ENGTB_NATIVE_OBJECTS)
	@mkdir -p $(@D)
	$(CXX) $(ENGTB_CXXFLAGS) $(DV_DIR)/iss/test_iss.cpp $(DV_DIR)/iss/kn_native.cpp \
	    $(ENGTB_ISS_SOURCES) $(ENGTB_NATIVE_OBJECTS) -o $@

test-iss.build: $(ENGTB_BUILD)/test_iss $(ENGTB_CASE_IMAGES) $(ENGTB_FW_IMAGES)

test-iss: test-iss.build
	$(ENGTB_BUILD)/test_iss --cases $(ENGTB_CASES) --fw $(BUILD_DIR)/fw

# Engine on Verilator against the ISS. The shared include files define every project constant
# and the engine uses few of them, so unused parameters are not reported here.
$(ENGTB_BUILD)/obj/Vtb_eng: $(DV_DIR)/eng/tb_eng.cpp $(ENGTB_ISS_SOURCES) $(ENGTB_ISS_HEADERS) \
                            $(ENGTB_RTL) $(ENGTB_SVA)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) -Wno-UNUSEDPARAM --top-module kn_eng -Mdir $(@D) -o $(@F) \
	    -F $(RTL_DIR)/eng/eng.f $(ENGTB_SVA) $(KN_LINT_WAIVERS) \
	    -CFLAGS -std=c++17 -CFLAGS -I$(abspath $(DV_DIR)/iss) -CFLAGS -I$(abspath $(DV_DIR)/common) \
	    $(abspath $(DV_DIR)/eng/tb_eng.cpp $(ENGTB_ISS_SOURCES))

test-eng.build: $(ENGTB_BUILD)/obj/Vtb_eng $(ENGTB_CASE_IMAGES) $(ENGTB_FW_IMAGES)

test-eng: test-eng.build
	$(ENGTB_BUILD)/obj/Vtb_eng --cases $(ENGTB_CASES) --fw $(BUILD_DIR)/fw
