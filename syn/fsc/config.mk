# kn_fsc alone in the ASAP7 reference flow
export DESIGN_NAME = kn_fsc
KN_UNIT_FILES = common/% fsc/kn_fsc%

# Keep every group of line state sets (kn_fsc_sets) and the larger submodules as modules, so
# that ABC maps the unit in parts. Flat, the unit goes into ABC as one netlist of about 265,000
# gates, on which its speed script runs for more than 59 minutes of CPU time. The slang
# front end gives every instance its own module, so the 64 groups are mapped one by one.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000

include $(dir $(DESIGN_CONFIG))../flow.mk
