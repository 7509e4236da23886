# kn_cluster in the ASAP7 reference flow, with each engine a black box
export DESIGN_NAME = kn_cluster
KN_UNIT_FILES = common/% eng/%
include $(dir $(DESIGN_CONFIG))../flow.mk

# The engine is synthesized once in its own run (syn/eng), and timing links that netlist into
# all 16 instances. Yosys would otherwise map each instance on its own.
export SYNTH_BLACKBOXES = kn_eng
