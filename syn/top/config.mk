# kn_top glue in the ASAP7 reference flow, with every unit a black box
export DESIGN_NAME = kn_top
include $(dir $(DESIGN_CONFIG))../flow.mk

# Each unit is synthesized flat in its own run, and timing links their netlists into this one.
# A flat run of the whole block runs out of memory or does not finish technology mapping.
export SYNTH_BLACKBOXES = kn_hif kn_rx kn_pbuf kn_fex kn_dsp kn_fsc kn_flk kn_cluster kn_mtr kn_ord \
                          kn_fmo kn_tx kn_age kn_csr kn_err
