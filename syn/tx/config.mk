# kn_tx alone in the ASAP7 reference flow
export DESIGN_NAME = kn_tx
KN_UNIT_FILES = common/% ord/kn_tx%
include $(dir $(DESIGN_CONFIG))../flow.mk
