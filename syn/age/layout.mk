# kn_age layout in the ASAP7 reference flow
include $(dir $(DESIGN_CONFIG))config.mk

# Size the core for the seven register file macros with their 10 um halos, which take 9,500 um^2
# and would fill half of a core at 30%
export CORE_UTILIZATION = 22
