# Layout of the units in the ASAP7 reference flow (outside CI)

# Units that make pnr lays out, one at a time, each whole or at the sizes of its layout config
PNR_UNITS = ord csr hif age err mtr pbuf rx

PNR_BUILD = $(abspath $(BUILD_DIR))
PNR_CORES ?= 2
PNR_CONFIGS = $(patsubst syn/%/layout.mk,%,$(wildcard syn/*/layout.mk))
pnr_logs = $(PNR_BUILD)/pnr_$(1)/logs/asap7/kn_$(1)/base

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_CONFIGS)) $(addprefix pnr-run-,$(PNR_CONFIGS))

# Run every listed unit even when one fails, then report them all
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr-run-$$unit || status=1; done; \
	    python3 syn/pnr_report.py $(PNR_BUILD) $(PNR_UNITS) || status=1; exit $$status

pnr-report:
	python3 syn/pnr_report.py $(PNR_BUILD) $(PNR_UNITS)

$(addprefix pnr-,$(PNR_CONFIGS)): pnr-%: pnr-run-%
	python3 syn/pnr_report.py $(PNR_BUILD) $*

# Run the flow from synthesis to the final report, with the output in flow.log
$(addprefix pnr-run-,$(PNR_CONFIGS)): pnr-run-%:
	@mkdir -p $(PNR_BUILD)/pnr_$*
	@echo "layout of kn_$* in $(PNR_BUILD)/pnr_$*, flow output in flow.log there"
	TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/$*)/layout.mk \
	    KN_RTL_DIR=$(abspath $(RTL_DIR)) WORK_HOME=$(PNR_BUILD)/pnr_$* NUM_CORES=$(PNR_CORES) \
	    $(call pnr_logs,$*)/6_report.log > $(PNR_BUILD)/pnr_$*/flow.log 2>&1
	@echo "layout of kn_$* finished"
