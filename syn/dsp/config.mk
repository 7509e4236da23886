# kn_dsp alone in the ASAP7 reference flow
export DESIGN_NAME = kn_dsp
KN_UNIT_FILES = common/% dsp/% fex/kn_fex_hash.v

# Keep the largest modules (the lock table and the context pool among them) as modules, so
# that ABC maps a few parts instead of one flat netlist of about 150,000 gates, on which its
# speed script runs for more than 54 minutes of CPU time
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 25000

include $(dir $(DESIGN_CONFIG))../flow.mk
