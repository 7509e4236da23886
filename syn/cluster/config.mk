# kn_cluster alone in the ASAP7 reference flow
export DESIGN_NAME = kn_cluster
include $(dir $(DESIGN_CONFIG))../flow.mk

# Keep each engine a module, as the full-size run does. The flattened run was still in
# technology mapping after 35 minutes on the shared machine.
export SYNTH_HIERARCHICAL = 1
