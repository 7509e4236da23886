# kn_flk alone in the ASAP7 reference flow
export DESIGN_NAME = kn_flk
KN_UNIT_FILES = common/% fsc/kn_flk% fex/kn_fex_hash.v
include $(dir $(DESIGN_CONFIG))../flow.mk
