# kn_ord alone in the ASAP7 reference flow
export DESIGN_NAME = kn_ord
include $(dir $(DESIGN_CONFIG))../flow.mk
