# kn_flk alone in the ASAP7 reference flow
export DESIGN_NAME = kn_flk
include $(dir $(DESIGN_CONFIG))../flow.mk
