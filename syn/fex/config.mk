# kn_fex alone in the ASAP7 reference flow
export DESIGN_NAME = kn_fex
include $(dir $(DESIGN_CONFIG))../flow.mk
