# Control path: register file, error manager and host queues

CTL_BUILD = $(BUILD_DIR)/ctl
CTL_RTL = $(wildcard $(RTL_DIR)/ctl/*.v $(RTL_DIR)/ctl/*.vh $(RTL_DIR)/ctl/*.f $(RTL_DIR)/include/*.vh \
    $(RTL_DIR)/common/*.v $(RTL_DIR)/common/*.vh $(RTL_DIR)/common/*.f)
CTL_SVA = $(DV_DIR)/sva/kn_csr_chk.sv $(DV_DIR)/sva/kn_err_chk.sv $(DV_DIR)/sva/kn_hif_chk.sv

TEST_TARGETS += test-csr-smoke test-hif-smoke test-regs-header

LINT_TOPS += kn_csr:$(RTL_DIR)/ctl/ctl.f
LINT_TOPS += kn_err:$(RTL_DIR)/ctl/ctl.f
LINT_TOPS += kn_hif:$(RTL_DIR)/ctl/ctl.f

ELAB_TOPS += kn_csr:$(RTL_DIR)/ctl/ctl.f
ELAB_TOPS += kn_err:$(RTL_DIR)/ctl/ctl.f
ELAB_TOPS += kn_hif:$(RTL_DIR)/ctl/ctl.f

CTL_WAIVERS = $(KN_LINT_WAIVERS)
CTL_TB_FLAGS = -CFLAGS -std=c++17 -CFLAGS -I$(abspath sw/include)

# Register file and error manager through the bus, with their checkers bound
test-csr-smoke.build: $(CTL_BUILD)/csr_smoke/Vkn_csr_smoke_top

test-csr-smoke: test-csr-smoke.build
	$(CTL_BUILD)/csr_smoke/Vkn_csr_smoke_top

$(CTL_BUILD)/csr_smoke/Vkn_csr_smoke_top: $(DV_DIR)/csr_smoke/kn_csr_smoke_top.v \
    $(DV_DIR)/csr_smoke/tb_csr_smoke.cpp $(CTL_RTL) $(CTL_SVA) sw/include/kn_regs.h
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) $(CTL_TB_FLAGS) $(CTL_WAIVERS) --top-module kn_csr_smoke_top -Mdir $(@D) -o $(@F) \
	    -F $(RTL_DIR)/ctl/ctl.f $(KN_COMMON_SVA) $(CTL_SVA) \
	    $(DV_DIR)/csr_smoke/kn_csr_smoke_top.v $(abspath $(DV_DIR)/csr_smoke/tb_csr_smoke.cpp)

# Punt admission and inject queue against a model of the admission rule
test-hif-smoke.build: $(CTL_BUILD)/hif_smoke/Vkn_hif

test-hif-smoke: test-hif-smoke.build
	$(CTL_BUILD)/hif_smoke/Vkn_hif

$(CTL_BUILD)/hif_smoke/Vkn_hif: $(DV_DIR)/csr_smoke/tb_hif_smoke.cpp $(CTL_RTL) $(CTL_SVA) sw/include/kn_regs.h
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) $(CTL_TB_FLAGS) $(CTL_WAIVERS) --top-module kn_hif -Mdir $(@D) -o $(@F) \
	    -F $(RTL_DIR)/ctl/ctl.f $(KN_COMMON_SVA) $(DV_DIR)/sva/kn_hif_chk.sv \
	    $(abspath $(DV_DIR)/csr_smoke/tb_hif_smoke.cpp)

# C register header against the RTL localparams
test-regs-header.build:
	$(PYTHON) $(DV_DIR)/regs/check_regs.py --rtl-dir $(RTL_DIR) --header sw/include/kn_regs.h \
	    --build-dir $(CTL_BUILD)/regs --build-only

test-regs-header: test-regs-header.build
	$(PYTHON) $(DV_DIR)/regs/check_regs.py --rtl-dir $(RTL_DIR) --header sw/include/kn_regs.h \
	    --build-dir $(CTL_BUILD)/regs
