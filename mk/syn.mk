# Synthesis of kn_top and of single units in the ASAP7 reference flow (outside CI)

BUILD_DIR ?= build
RTL_DIR ?= rtl
FLOW_HOME ?= /opt/orfs/flow

SYN_UNITS = fex dsp fsc flk cluster pbuf ord fmo tx csr err hif age
SYN_TOP_UNITS = u_csr u_hif u_rx u_pbuf u_fex u_dsp u_fsc u_flk u_cluster u_mtr u_ord u_fmo u_tx u_age u_err
SYN_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
             fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 fakeram_256x128 fakeram_256x64 \
             fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 \
             fakeregfile_64x64
SYN_STA_LIBS = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                 OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,\
                 $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group)) \
               $(foreach macro,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

.PHONY: synth synth-sta $(addprefix synth-,$(SYN_UNITS)) $(addprefix synth-sta-,$(SYN_UNITS))

# Run the flow's synthesis, then slow-corner timing of the netlist: $(1) design, $(2) config
# folder, $(3) work folder, $(4) instances to report one by one
define kn_synth
	@mkdir -p $(3)
	@echo "synthesis of $(1) into $(3)"
	TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath $(2))/config.mk \
	    KN_RTL_DIR=$(abspath $(RTL_DIR)) WORK_HOME=$(3) synth
	$(call kn_sta,$(1),$(2),$(3),$(4))
endef

define kn_sta
	@echo "slow-corner timing of $(1)"
	KN_STA_TOP=$(1) KN_STA_LIBS="$(SYN_STA_LIBS)" KN_STA_UNITS="$(4)" \
	    KN_STA_NETLIST=$(3)/results/asap7/$(1)/base/1_2_yosys.v \
	    KN_STA_SDC=$(abspath $(2))/constraint.sdc \
	    KN_STA_REPORT=$(3)/reports/asap7/$(1)/base/timing.rpt \
	    sta -no_init -exit syn/sta.tcl
	@echo "reports in $(3)/reports/asap7/$(1)/base"
endef

synth:
	$(call kn_synth,kn_top,syn/top,$(abspath $(BUILD_DIR))/syn_top,$(SYN_TOP_UNITS))

# Time an existing kn_top netlist again, for example after a change to the script
synth-sta:
	$(call kn_sta,kn_top,syn/top,$(abspath $(BUILD_DIR))/syn_top,$(SYN_TOP_UNITS))

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	$(call kn_synth,kn_$*,syn/$*,$(abspath $(BUILD_DIR))/syn_$*,)

$(addprefix synth-sta-,$(SYN_UNITS)): synth-sta-%:
	$(call kn_sta,kn_$*,syn/$*,$(abspath $(BUILD_DIR))/syn_$*,)
