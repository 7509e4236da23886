# kn_age alone in the ASAP7 reference flow
export DESIGN_NAME = kn_age
include $(dir $(DESIGN_CONFIG))../flow.mk
