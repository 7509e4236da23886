# kn_fsc alone in the ASAP7 reference flow
export DESIGN_NAME = kn_fsc
KN_UNIT_FILES = common/% fsc/kn_fsc%
include $(dir $(DESIGN_CONFIG))../flow.mk
