# kn_hif alone in the ASAP7 reference flow
export DESIGN_NAME = kn_hif
include $(dir $(DESIGN_CONFIG))../flow.mk
