# kn_top in the ASAP7 reference flow
export DESIGN_NAME = kn_top
include $(dir $(DESIGN_CONFIG))../flow.mk
