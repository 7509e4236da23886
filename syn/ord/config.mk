# kn_ord alone in the ASAP7 reference flow
export DESIGN_NAME = kn_ord
KN_UNIT_FILES = common/% ord/kn_ord.v
include $(dir $(DESIGN_CONFIG))../flow.mk
