# kn_rx layout in the ASAP7 reference flow, with shorter queues
include $(dir $(DESIGN_CONFIG))config.mk

# Halve the descriptor and drop queues, because the unit has 43,017 cells at full size and these
# are its only size parameters
export VERILOG_TOP_PARAMS = DESC_DEPTH 4 DROP_DEPTH 4

# Take the platform's macro halo, as syn/flow.mk does, and size the core for the 25 register
# file macros with their halos (23,900 um^2), which would take more than a core at 40%
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION = 12

# Take the layout steps of the shared flow file, which this config does not include
export POST_FLOORPLAN_TCL = $(abspath $(dir $(DESIGN_CONFIG))../pnr_constraints.tcl)
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))../pnr_signoff.tcl)
