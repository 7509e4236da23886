# kn_flk alone in the ASAP7 reference flow
export DESIGN_NAME = kn_flk
KN_UNIT_FILES = common/% fsc/kn_flk% fex/kn_fex_hash.v

# Keep the write buffer, its patch multiplexer trees and the other large submodules as modules,
# so that ABC maps the unit in parts. Flat, ABC's speed script does not finish the unit within
# 45 minutes of CPU time.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000

include $(dir $(DESIGN_CONFIG))../flow.mk
