# kn_err alone in the ASAP7 reference flow
export DESIGN_NAME = kn_err
KN_UNIT_FILES = common/% ctl/kn_err.v
include $(dir $(DESIGN_CONFIG))../flow.mk
