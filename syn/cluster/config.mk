# kn_cluster alone in the ASAP7 reference flow
export DESIGN_NAME = kn_cluster
include $(dir $(DESIGN_CONFIG))../flow.mk
