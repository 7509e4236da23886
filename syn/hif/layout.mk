# kn_hif layout in the ASAP7 reference flow
include $(dir $(DESIGN_CONFIG))config.mk

# Size the core for the ten register file macros with their 10 um halos, which take 13,600 um^2
# and would fill three quarters of a core at 30%
export CORE_UTILIZATION = 18
