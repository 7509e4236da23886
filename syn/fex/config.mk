# kn_fex alone in the ASAP7 reference flow
export DESIGN_NAME = kn_fex
KN_UNIT_FILES = common/% fex/%
include $(dir $(DESIGN_CONFIG))../flow.mk
