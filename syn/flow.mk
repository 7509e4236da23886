# Kalocsa-NPU designs in the ASAP7 reference flow
#
# A design config sets DESIGN_NAME and KN_UNIT_FILES and includes this file. Slang elaborates
# only the modules below DESIGN_NAME.

KN_SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
KN_RTL_DIR ?= $(abspath $(KN_SYN_DIR)/../../rtl)

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Read the unit's own files from the file list of simulation, with the macro wrappers. The flow
# runs a design again when one of these files is newer than its netlist, so a unit config names
# only what its unit instantiates.
KN_UNIT_FILES ?= %
KN_TOP_SOURCES := $(filter $(KN_UNIT_FILES),$(shell sed -n 's/^\([a-z].*\.v\)$$/\1/p' $(KN_RTL_DIR)/kn_top.f))
export VERILOG_FILES = $(addprefix $(KN_RTL_DIR)/,$(KN_TOP_SOURCES)) \
                       $(KN_RTL_DIR)/common/kn_ram_sp_macro.v $(KN_RTL_DIR)/common/kn_ram_1r1w_macro.v
export VERILOG_INCLUDE_DIRS = $(addprefix $(KN_RTL_DIR)/,include common rx fex dsp fsc eng mtr ord ctl age)
export VERILOG_DEFINES = -D KN_SYNTH_MACROS
export SDC_FILE = $(KN_SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Raise the flow's flop-array limit from 4,096 bits to the size of the lock table's hash column
# (256 x 41 bits), which the architecture keeps in flops so that it can be searched every cycle.
# Two arrays in kn_flk also pass only because of this: the fill queue (8 x 610 bits) and the read
# slots' line addresses (128 x 34 bits).
export SYNTH_MEMORY_MAX_BITS = 10496

# Every macro that a RAM wrapper can select
KN_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
            fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 fakeram_256x128 fakeram_256x64 \
            fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 \
            fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(KN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Layout settings, which synthesis does not read
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.5

# Keep the platform's 10 um halo around every macro, because a fakeram has all its pins on one
# edge under its M1 to M4 blockage and they need room to leave it
export MACRO_PLACE_HALO = 10 10

export POST_FLOORPLAN_TCL = $(abspath $(KN_SYN_DIR)/../pnr_constraints.tcl)
export POST_FINAL_REPORT_TCL = $(abspath $(KN_SYN_DIR)/../pnr_signoff.tcl)
