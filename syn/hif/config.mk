# kn_hif alone in the ASAP7 reference flow
export DESIGN_NAME = kn_hif
KN_UNIT_FILES = common/% ctl/kn_hif.v
include $(dir $(DESIGN_CONFIG))../flow.mk
