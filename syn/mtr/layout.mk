# kn_mtr layout in the ASAP7 reference flow
include $(dir $(DESIGN_CONFIG))config.mk

# Take the layout steps of the shared flow file, which this config does not include
export POST_FLOORPLAN_TCL = $(abspath $(dir $(DESIGN_CONFIG))../pnr_constraints.tcl)
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))../pnr_signoff.tcl)
