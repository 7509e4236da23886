# kn_ord layout in the ASAP7 reference flow
include $(dir $(DESIGN_CONFIG))config.mk

# Size the core for the six 256x256 macros with their 10 um halos, which take 33,200 um^2 and
# would fill more than half of a core at 30%
export CORE_UTILIZATION = 20
