# kn_pbuf alone in the ASAP7 reference flow
export DESIGN_NAME = kn_pbuf
KN_UNIT_FILES = common/% rx/kn_pbuf%
include $(dir $(DESIGN_CONFIG))../flow.mk
