# kn_err alone in the ASAP7 reference flow
export DESIGN_NAME = kn_err
include $(dir $(DESIGN_CONFIG))../flow.mk
