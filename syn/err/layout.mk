# kn_err layout in the ASAP7 reference flow
include $(dir $(DESIGN_CONFIG))config.mk
