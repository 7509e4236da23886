# kn_top in the ASAP7 reference flow
export DESIGN_NAME = kn_top
include $(dir $(DESIGN_CONFIG))../flow.mk

# Keep each unit a module, so that each unit's paths can be reported by instance. Yosys still
# maps each engine instance on its own. The area script of the technology mapping is used for the
# full-size run to shorten it, because the flattened run with the speed script was still in
# coarse synthesis after half an hour on the shared machine. The unit runs use the speed script
# unless ABC_AREA=1 is given.
export SYNTH_HIERARCHICAL = 1
export ABC_AREA = 1
