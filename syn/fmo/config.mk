# kn_fmo alone in the ASAP7 reference flow
export DESIGN_NAME = kn_fmo
KN_UNIT_FILES = common/% ord/kn_fmo%
include $(dir $(DESIGN_CONFIG))../flow.mk
