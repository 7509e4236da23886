# kn_dsp alone in the ASAP7 reference flow
export DESIGN_NAME = kn_dsp
include $(dir $(DESIGN_CONFIG))../flow.mk
