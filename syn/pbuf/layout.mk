# kn_pbuf layout in the ASAP7 reference flow
include $(dir $(DESIGN_CONFIG))config.mk

# Size the core for the 63 macros with their 10 um halos, which take 282,000 um^2 and would fill
# 70% of a core at 30%
export CORE_UTILIZATION = 22
