# kn_csr alone in the ASAP7 reference flow
export DESIGN_NAME = kn_csr
KN_UNIT_FILES = common/% ctl/kn_csr%
include $(dir $(DESIGN_CONFIG))../flow.mk
