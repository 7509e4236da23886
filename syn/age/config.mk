# kn_age alone in the ASAP7 reference flow
export DESIGN_NAME = kn_age
KN_UNIT_FILES = common/% age/% fex/kn_fex_hash.v
include $(dir $(DESIGN_CONFIG))../flow.mk
