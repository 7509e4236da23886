# Gate-level checks of the synthesized netlists (outside CI)

# Units whose netlists are started from X in Icarus Verilog
GATE_XRESET_UNITS = ord tx csr err hif age

GATE_BUILD = $(abspath $(BUILD_DIR))/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v OA_RVT_TT_201020.v \
    SIMPLE_RVT_TT_201020.v INVBUF_RVT_TT_201020.v SEQ_RVT_TT_220101.v)
GATE_RAM_MODELS = $(wildcard $(RTL_DIR)/common/sim/fake*.v)

# Verilator evaluates the platform's table-based flop models in the same step as their loads, so
# its build takes the combinational models from the platform and the flops from the flow's own
# Verilator models and from dv/gate/cells, which update with nonblocking assignments
GATE_VERILATOR_CELLS = $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v OA_RVT_TT_201020.v \
    SIMPLE_RVT_TT_201020.v INVBUF_RVT_TT_201020.v) $(GATE_CELL_DIR)/dff.v $(wildcard $(DV_DIR)/gate/cells/*.v)
gate_netlist = $(abspath $(BUILD_DIR))/syn_$(1)/results/asap7/kn_$(1)/base/1_2_yosys.v

# The back-end smoke test with kn_ord as its netlist, without the checker bound into kn_ord
GATE_ORD_RTL = $(addprefix $(RTL_DIR)/ord/,kn_fmo_edit.v kn_fmo.v kn_tx_stream.v kn_tx.v)
GATE_ORD_SVA = $(DV_DIR)/sva/kn_fmo_chk.sv $(DV_DIR)/sva/kn_tx_chk.sv

.PHONY: gate gate-xreset gate-ord-smoke

gate: gate-xreset gate-ord-smoke

# Check every listed unit, then fail if any failed
gate-xreset: $(addprefix synth-netlist-,$(GATE_XRESET_UNITS))
	@status=0; for unit in $(GATE_XRESET_UNITS); do \
	    echo "gate-xreset: kn_$$unit"; \
	    $(PYTHON) $(DV_DIR)/gate/kn_gate_xreset.py --top kn_$$unit --netlist $(call gate_netlist,$$unit) \
	        --build $(GATE_BUILD)/xreset_$$unit --iverilog $(IVERILOG) $(GATE_CELL_MODELS) $(GATE_RAM_MODELS) \
	        || status=1; done; \
	    if [ $$status -eq 0 ]; then echo "gate-xreset: pass"; else echo "gate-xreset: FAIL"; fi; exit $$status

# The netlist and the platform's cell models are not lint clean, so their warnings do not stop the build
$(GATE_BUILD)/ord_smoke/Vkn_ord_smoke_top: $(ORD_SMOKE_SOURCES) $(ORD_SMOKE_TOP) $(ORD_RTL) $(GATE_ORD_SVA) \
    $(call gate_netlist,ord) $(GATE_VERILATOR_CELLS)
	@mkdir -p $(@D)
	$(VERILATOR) $(KN_VERILATOR_FLAGS) -Wno-fatal --top-module kn_ord_smoke_top -Mdir $(@D) -o $(@F) \
	    -Wno-UNUSEDPARAM -Wno-MODDUP -F $(RTL_DIR)/rx/rx.f +incdir+$(RTL_DIR)/ord $(GATE_ORD_RTL) \
	    $(call gate_netlist,ord) $(GATE_VERILATOR_CELLS) $(GATE_RAM_MODELS) $(KN_COMMON_SVA) $(GATE_ORD_SVA) \
	    $(ORD_SMOKE_TOP) -CFLAGS -std=c++17 $(abspath $(DV_DIR)/ord_smoke/tb_ord_smoke.cpp) \
	    $(abspath $(DV_DIR)/ord_smoke/kn_edit_model.cpp) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

gate-ord-smoke: $(GATE_BUILD)/ord_smoke/Vkn_ord_smoke_top
	@echo "gate-ord-smoke: back-end smoke test with the kn_ord netlist"
	$(GATE_BUILD)/ord_smoke/Vkn_ord_smoke_top

# The system test on kn_top with the netlists of these units in place of their RTL
GATE_SYS_UNITS = ord tx csr err hif age
GATE_SYS_CASES = fwd_clean fwd_backpressure malformed srtcm_clean srtcm_aware fw_tcp fw_lookup_error fw_inject \
    watchdog_fwd reset_mid_traffic host_punt_full host_backpressure_full_rate host_inject_interleaved \
    host_inject_to_mac host_inject_malformed host_table_init host_reset_ports age_expire age_tcp_states age_race \
    scrub_arrays

# RTL files of each unit in the list of kn_top, which its netlist replaces
GATE_SYS_FILES_ord = ord/kn_ord.v
GATE_SYS_FILES_tx = ord/kn_tx%
GATE_SYS_FILES_csr = ctl/kn_csr%
GATE_SYS_FILES_err = ctl/kn_err.v
GATE_SYS_FILES_hif = ctl/kn_hif.v
GATE_SYS_FILES_age = age/%
GATE_SYS_FILES_rx = rx/kn_rx%
GATE_SYS_FILES_pbuf = rx/kn_pbuf%
GATE_SYS_FILES_mtr = mtr/%
GATE_SYS_FILES_fmo = ord/kn_fmo%
GATE_SYS_FILES_fex = fex/kn_fex.v fex/kn_fex_decode.v fex/kn_fex_merge.v fex/kn_fex_loop.v fex/kn_fex_post.v

GATE_SYS_BUILD = $(GATE_BUILD)/sys
GATE_SYS_WAIVERS = $(DV_DIR)/gate/kn_gate_sys.vlt
GATE_SYS_TOP_FILES = $(shell sed -n 's/^\([a-z].*\.v\)$$/\1/p' $(SYS_TOP_LIST))
GATE_SYS_RTL = $(addprefix $(RTL_DIR)/,$(filter-out $(foreach unit,$(GATE_SYS_UNITS),$(GATE_SYS_FILES_$(unit))),\
    $(GATE_SYS_TOP_FILES)))
GATE_SYS_INCLUDES = $(addprefix +incdir+$(RTL_DIR)/,$(shell sed -n 's/^+incdir+//p' $(SYS_TOP_LIST)))
GATE_SYS_FLAT = $(foreach unit,$(GATE_SYS_UNITS),$(GATE_SYS_BUILD)/kn_$(unit)_flat.v)

# Checkers bound into a replaced unit read its internal signals, and so does the occupancy probe
# (kn_rx and kn_ord), so they are left out. The probe only feeds the target reports.
GATE_SYS_CHECKERS = $(filter-out $(foreach unit,$(GATE_SYS_UNITS),$(DV_DIR)/sva/kn_$(unit)_chk.sv) \
    $(DV_DIR)/sva/kn_sys_perf_probe.sv,$(SYS_CHECKERS))

# Cell models that Yosys can read, without the platform's unused UDP tables and timing blocks
GATE_FLAT_CELLS = $(addprefix $(GATE_BUILD)/cells/asap7sc7p5t_,AO_RVT_TT_201020.v OA_RVT_TT_201020.v \
    SIMPLE_RVT_TT_201020.v INVBUF_RVT_TT_201020.v)

$(GATE_BUILD)/cells/%.v: $(GATE_CELL_DIR)/%.v
	@mkdir -p $(@D)
	sed -e '/^primitive/,/^endprimitive/d' -e '/^[[:space:]]*specify/,/^[[:space:]]*endspecify/d' $< > $@

# Expand the prerequisites below a second time, for the unit's name and for the testbench lists,
# which mk/sys_tb.mk sets after this file is read
.SECONDEXPANSION:

# Flatten each netlist with its cell models into one module, keeping the macros as instances.
# Verilator's inlining time grows much faster than the number of cell instances, while one flat
# module builds in about linear time.
$(GATE_SYS_BUILD)/kn_%_flat.v: $$(call gate_netlist,$$*) $(GATE_FLAT_CELLS) $(GATE_CELL_DIR)/dff.v \
    $(wildcard $(DV_DIR)/gate/cells/*.v) $(GATE_RAM_MODELS)
	@mkdir -p $(@D)
	@echo "gate-sys: flattening the kn_$* netlist with its cell models"
	TMPDIR=/tmp $(YOSYS) -q -l $(@D)/kn_$*_flat.log -p "read_verilog -lib $(GATE_RAM_MODELS); \
	    read_verilog $(GATE_FLAT_CELLS) $(GATE_CELL_DIR)/dff.v $(wildcard $(DV_DIR)/gate/cells/*.v); \
	    read_verilog $<; hierarchy -check -top kn_$*; proc; flatten; opt_clean; write_verilog -noattr $@"

.PHONY: gate-sys gate-sys.build

gate: gate-sys

$(GATE_SYS_BUILD)/Vkn_top: $$(SYS_TB_SOURCES) $$(SYS_TB_HEADERS) $$(SYS_OBJECTS) $$(SYS_RTL) $$(SYS_SVA) \
    $(GATE_SYS_FLAT) $(GATE_SYS_WAIVERS)
	@mkdir -p $(@D)
	@rm -f $@
	@echo "gate-sys: building kn_top with the netlists of $(GATE_SYS_UNITS)"
	$(VERILATOR) $(KN_VERILATOR_FLAGS) -Wno-UNUSEDPARAM -Werror-MODDUP --top-module kn_top -Mdir $(@D) -o $(@F) \
	    $(GATE_SYS_INCLUDES) $(GATE_SYS_RTL) $(GATE_SYS_FLAT) $(GATE_RAM_MODELS) \
	    $(GATE_SYS_CHECKERS) $(KN_LINT_WAIVERS) $(GATE_SYS_WAIVERS) $(SYS_TB_FLAGS) $(abspath $(SYS_TB_SOURCES)) \
	    > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(GATE_SYS_BUILD)/Vkn_top: KN_BUILD_JOBS := $(KN_SYS_BUILD_JOBS)

# Build each netlist in the flow, which skips a netlist that is newer than its sources
$(foreach unit,$(sort ord $(GATE_SYS_UNITS)),$(eval $(call gate_netlist,$(unit)): synth-netlist-$(unit)))

gate-sys.build: $(GATE_SYS_BUILD)/Vkn_top $$(SYS_FW_IMAGES) $$(SYS_CASES)/generated \
    $$(SYS_CASES)/generated-recovery $$(SYS_RECOVERY_IMAGES) $$(SYS_CASES)/generated-nat $$(SYS_INTEGRITY_IMAGES)

# Run each case in its own process, then fail if any failed
gate-sys: gate-sys.build
	@status=0; for case in $(GATE_SYS_CASES); do \
	    echo "gate-sys: case $$case"; \
	    $(GATE_SYS_BUILD)/Vkn_top --cases $(SYS_CASES) --fw $(BUILD_DIR)/fw --out $(GATE_SYS_BUILD)/run \
	        --case $$case $(SYS_KNOWN) || status=1; done; \
	    if [ $$status -eq 0 ]; then echo "gate-sys: pass"; else echo "gate-sys: FAIL"; fi; exit $$status
