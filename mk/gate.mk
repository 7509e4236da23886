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

$(call gate_netlist,ord): synth-netlist-ord

gate-ord-smoke: $(GATE_BUILD)/ord_smoke/Vkn_ord_smoke_top
	@echo "gate-ord-smoke: back-end smoke test with the kn_ord netlist"
	$(GATE_BUILD)/ord_smoke/Vkn_ord_smoke_top
