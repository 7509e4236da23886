# kn_mtr layout in the ASAP7 reference flow
include $(dir $(DESIGN_CONFIG))config.mk

# Take the platform's macro halo, as syn/flow.mk does, and size the core for the 68 macros with
# their halos (485,000 um^2), which would fill two thirds of a core at 30%
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION = 22

# Take the layout steps of the shared flow file, which this config does not include
export POST_FLOORPLAN_TCL = $(abspath $(dir $(DESIGN_CONFIG))../pnr_constraints.tcl)
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))../pnr_signoff.tcl)
