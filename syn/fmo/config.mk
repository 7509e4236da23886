# kn_fmo alone in the ASAP7 reference flow
export DESIGN_NAME = kn_fmo
include $(dir $(DESIGN_CONFIG))../flow.mk
