# Common module tests

COMMON_BUILD = $(BUILD_DIR)/common
COMMON_SOURCES = $(wildcard $(RTL_DIR)/common/*.v $(RTL_DIR)/common/*.vh $(RTL_DIR)/common/*.f \
    $(RTL_DIR)/common/sim/*.v $(DV_DIR)/sva/*.sv $(DV_DIR)/common/*.h)

COMMON_TESTS = test-secded test-ram-flop test-ram-macro test-fifo-arb
TEST_TARGETS += $(COMMON_TESTS)

.PHONY: $(COMMON_TESTS) $(addsuffix .build,$(COMMON_TESTS))

COMMON_TOPS += kn_ram_sp:$(RTL_DIR)/common/common.f
COMMON_TOPS += kn_ram_1r1w:$(RTL_DIR)/common/common.f
COMMON_TOPS += kn_secded_enc:$(RTL_DIR)/common/common.f
COMMON_TOPS += kn_secded_dec:$(RTL_DIR)/common/common.f
COMMON_TOPS += kn_fifo:$(RTL_DIR)/common/common.f
COMMON_TOPS += kn_arb_rr:$(RTL_DIR)/common/common.f
COMMON_TOPS += kn_pick:$(RTL_DIR)/common/common.f
COMMON_TOPS += kn_rst_sync:$(RTL_DIR)/common/common.f
COMMON_TOPS += kn_ram_sp:$(RTL_DIR)/common/lint/kn_ram_sp_macros.f
COMMON_TOPS += kn_ram_sp:$(RTL_DIR)/common/lint/kn_ram_sp_macro_row.f
COMMON_TOPS += kn_ram_1r1w:$(RTL_DIR)/common/lint/kn_ram_1r1w_macros.f
COMMON_TOPS += kn_fifo:$(RTL_DIR)/common/lint/kn_fifo_ram.f
COMMON_TOPS += kn_arb_rr:$(RTL_DIR)/common/lint/kn_arb_rr_64.f
COMMON_TOPS += kn_rst_sync:$(RTL_DIR)/common/lint/kn_rst_sync_3.f

LINT_TOPS += $(COMMON_TOPS)
ELAB_TOPS += $(COMMON_TOPS)

# SECDED encoder and decoder against a reference code
test-secded.build: $(COMMON_BUILD)/secded/Vtb_secded

test-secded: test-secded.build
	$(COMMON_BUILD)/secded/Vtb_secded

$(COMMON_BUILD)/secded/Vtb_secded: $(DV_DIR)/common/tb_secded.v $(DV_DIR)/common/tb_secded.cpp $(COMMON_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) --top-module tb_secded -Mdir $(@D) -o $(@F) \
	    -F $(RTL_DIR)/common/common.f $(DV_DIR)/common/tb_secded.v $(abspath $(DV_DIR)/common/tb_secded.cpp)

# RAM wrappers, once as flops and once tiled on the macro models
test-ram-flop.build: $(COMMON_BUILD)/ram_flop/Vtb_ram

test-ram-flop: test-ram-flop.build
	$(COMMON_BUILD)/ram_flop/Vtb_ram

$(COMMON_BUILD)/ram_flop/Vtb_ram: $(DV_DIR)/common/tb_ram.v $(DV_DIR)/common/tb_ram.cpp $(COMMON_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) --top-module tb_ram -Mdir $(@D) -o $(@F) \
	    -F $(RTL_DIR)/common/common.f $(KN_COMMON_SVA) \
	    $(DV_DIR)/common/tb_ram.v $(abspath $(DV_DIR)/common/tb_ram.cpp)

test-ram-macro.build: $(COMMON_BUILD)/ram_macro/Vtb_ram

test-ram-macro: test-ram-macro.build
	$(COMMON_BUILD)/ram_macro/Vtb_ram

$(COMMON_BUILD)/ram_macro/Vtb_ram: $(DV_DIR)/common/tb_ram.v $(DV_DIR)/common/tb_ram.cpp $(COMMON_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) --top-module tb_ram -Mdir $(@D) -o $(@F) -CFLAGS -DKN_EXPECT_TILES \
	    -F $(RTL_DIR)/common/common_synth.f -F $(RTL_DIR)/common/sim/fakeram_sim.f $(KN_COMMON_SVA) \
	    $(DV_DIR)/common/tb_ram.v $(abspath $(DV_DIR)/common/tb_ram.cpp)

# FIFO in flops and on RAM, arbiters at 16 and 64 requesters
test-fifo-arb.build: $(COMMON_BUILD)/fifo_arb/Vtb_fifo_arb

test-fifo-arb: test-fifo-arb.build
	$(COMMON_BUILD)/fifo_arb/Vtb_fifo_arb

$(COMMON_BUILD)/fifo_arb/Vtb_fifo_arb: $(DV_DIR)/common/tb_fifo_arb.v $(DV_DIR)/common/tb_fifo_arb.cpp $(COMMON_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) --top-module tb_fifo_arb -Mdir $(@D) -o $(@F) \
	    -F $(RTL_DIR)/common/common.f $(KN_COMMON_SVA) \
	    $(DV_DIR)/common/tb_fifo_arb.v $(abspath $(DV_DIR)/common/tb_fifo_arb.cpp)
