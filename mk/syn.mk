# Synthesis of kn_top and of single units in the ASAP7 reference flow (outside CI)

BUILD_DIR ?= build
RTL_DIR ?= rtl
FLOW_HOME ?= /opt/orfs/flow

SYN_BUILD = $(abspath $(BUILD_DIR))
SYN_UNITS = fex dsp fsc flk cluster pbuf ord fmo tx csr err hif age
SYN_BLOCK_UNITS = fsc flk eng dsp fmo cluster pbuf fex rx mtr ord tx csr err hif age
SYN_TOP_UNITS = u_csr u_hif u_rx u_pbuf u_fex u_dsp u_fsc u_flk u_cluster u_mtr u_ord u_fmo u_tx u_age u_err
SYN_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
             fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 fakeram_256x128 fakeram_256x64 \
             fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 \
             fakeregfile_64x64
SYN_STA_LIBS = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                 OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,\
                 $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group)) \
               $(foreach macro,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

syn_netlist = $(SYN_BUILD)/syn_$(1)/results/asap7/kn_$(1)/base/1_2_yosys.v
syn_sta_netlist = $(SYN_BUILD)/syn_$(1)/results/asap7/kn_$(1)/base/1_2_yosys_sta.v
SYN_STA_NETLISTS = $(call syn_sta_netlist,top) $(call syn_sta_netlist,cluster) \
                   $(foreach unit,$(filter-out cluster,$(SYN_BLOCK_UNITS)),$(call syn_netlist,$(unit)))

# Drop the parameter values of black-box instances, which OpenSTA cannot read. Yosys writes every
# parameter and localparam of the module on such an instance.
SYN_STRIP_PARAMS = /^  kn_[a-z_]* \#($$/,/^  ) /{/\#($$/{s/ \#($$//;p;};/^  ) /{s/^  ) /    /;p;};d;}
syn_strip = test ! -f $(call syn_netlist,$(1)) || sed -e '$(SYN_STRIP_PARAMS)' $(call syn_netlist,$(1)) > $(call syn_sta_netlist,$(1))

.PHONY: synth synth-sta synth-runs $(addprefix synth-,$(SYN_UNITS)) $(addprefix synth-sta-,$(SYN_UNITS) rx eng mtr) \
        $(addprefix synth-netlist-,$(SYN_BLOCK_UNITS) top)

# Run the flow's synthesis of syn/$(1) up to the netlist. The flow's make skips a design whose
# netlist is newer than its sources.
$(addprefix synth-netlist-,$(SYN_BLOCK_UNITS) top): synth-netlist-%:
	@mkdir -p $(SYN_BUILD)/syn_$*
	@echo "synthesis of kn_$* into $(SYN_BUILD)/syn_$*"
	TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/$*)/config.mk \
	    KN_RTL_DIR=$(abspath $(RTL_DIR)) WORK_HOME=$(SYN_BUILD)/syn_$* $(call syn_netlist,$*)

# Time netlists at the slow corner: $(1) design, $(2) config folder, $(3) work folder,
# $(4) instances to report one by one, $(5) netlists
define kn_sta
	@echo "slow-corner timing of $(1)"
	@mkdir -p $(3)/reports/asap7/$(1)/base
	KN_STA_TOP=$(1) KN_STA_LIBS="$(SYN_STA_LIBS)" KN_STA_UNITS="$(4)" KN_STA_NETLISTS="$(5)" \
	    KN_STA_SDC=$(abspath $(2))/constraint.sdc \
	    KN_STA_REPORT=$(3)/reports/asap7/$(1)/base/timing.rpt \
	    sta -no_init -exit syn/sta.tcl > $(3)/reports/asap7/$(1)/base/timing.log 2>&1; \
	    status=$$?; cat $(3)/reports/asap7/$(1)/base/timing.log; exit $$status
	@echo "reports in $(3)/reports/asap7/$(1)/base"
endef

# Whole block: every unit flat in its own run, the glue of kn_top with the units as black boxes,
# then one timing run over all netlists
synth: synth-runs
	$(call syn_strip,top)
	$(call syn_strip,cluster)
	$(call kn_sta,kn_top,syn/top,$(SYN_BUILD)/syn_top,$(SYN_TOP_UNITS),$(SYN_STA_NETLISTS))
	@echo "run times and peak memory of the synthesis runs"
	@for unit in top $(SYN_BLOCK_UNITS); do \
	    printf '%-8s ' $$unit; grep -h 'Elapsed time' $(SYN_BUILD)/syn_$$unit/logs/asap7/kn_$$unit/base/1_2_yosys.log \
	    || echo 'no run time in the log'; done

synth-runs: $(addprefix synth-netlist-,$(SYN_BLOCK_UNITS) top)

# Time an existing set of netlists again, for example after a change to the script
synth-sta:
	$(call syn_strip,top)
	$(call syn_strip,cluster)
	$(call kn_sta,kn_top,syn/top,$(SYN_BUILD)/syn_top,$(SYN_TOP_UNITS),$(SYN_STA_NETLISTS))

# One unit alone, with its own constraints. The cluster is timed with the engine's netlist.
$(addprefix synth-,$(SYN_UNITS)): synth-%: synth-netlist-%
	$(call syn_strip,$*)
	$(call kn_sta,kn_$*,syn/$*,$(SYN_BUILD)/syn_$*,,$(call syn_sta_netlist,$*) \
	    $(if $(filter cluster,$*),$(call syn_netlist,eng)))

synth-cluster: synth-netlist-eng

$(addprefix synth-sta-,$(SYN_UNITS) rx eng mtr): synth-sta-%:
	$(call syn_strip,$*)
	$(call kn_sta,kn_$*,syn/$*,$(SYN_BUILD)/syn_$*,,$(call syn_sta_netlist,$*) \
	    $(if $(filter cluster,$*),$(call syn_netlist,eng)))

# Cells of every kn_flk submodule before flattening, from a generic Yosys synthesis without ABC
SYN_STAT_FLK_FILES = $(filter common/% fsc/kn_flk% fex/kn_fex_hash.v,$(shell sed -n 's/^\([a-z].*\.v\)$$/\1/p' $(RTL_DIR)/kn_top.f)) \
                     common/kn_ram_sp_macro.v common/kn_ram_1r1w_macro.v
SYN_STAT_FLK_INCS = $(addprefix -I $(RTL_DIR)/,include common rx fex dsp fsc eng mtr ord ctl age)

.PHONY: synth-stat-flk
synth-stat-flk:
	@mkdir -p $(SYN_BUILD)/stat_flk
	@echo "hierarchical cell count of kn_flk into $(SYN_BUILD)/stat_flk"
	TMPDIR=/tmp $(YOSYS) -q -l $(SYN_BUILD)/stat_flk/yosys.log -p "\
	    read_liberty -lib $(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib; \
	    read_verilog -D KN_SYNTH_MACROS $(SYN_STAT_FLK_INCS) $(addprefix $(RTL_DIR)/,$(SYN_STAT_FLK_FILES)); \
	    hierarchy -top kn_flk; \
	    synth -top kn_flk -noabc -run begin:fine; \
	    tee -o $(SYN_BUILD)/stat_flk/coarse.txt stat; \
	    synth -top kn_flk -noabc -run fine:check; \
	    tee -o $(SYN_BUILD)/stat_flk/fine.txt stat"
	@echo "cells per module in $(SYN_BUILD)/stat_flk/fine.txt"
