# kn_dsp alone in the ASAP7 reference flow
export DESIGN_NAME = kn_dsp
KN_UNIT_FILES = common/% dsp/% fex/kn_fex_hash.v
include $(dir $(DESIGN_CONFIG))../flow.mk
