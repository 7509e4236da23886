# kn_rx alone on ASAP7
export PLATFORM = asap7
export DESIGN_NAME = kn_rx
export DESIGN_NICKNAME = kn_rx

KN_RTL_DIR ?= $(abspath $(dir $(DESIGN_CONFIG))/../../rtl)
KN_SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))

export VERILOG_FILES = $(KN_RTL_DIR)/common/kn_ram_1r1w.v \
                       $(KN_RTL_DIR)/common/kn_ram_1r1w_macro.v \
                       $(KN_RTL_DIR)/common/kn_fifo.v \
                       $(KN_RTL_DIR)/rx/kn_rx_sum.v \
                       $(KN_RTL_DIR)/rx/kn_rx.v
export VERILOG_INCLUDE_DIRS = $(KN_RTL_DIR)/include $(KN_RTL_DIR)/common $(KN_RTL_DIR)/rx
export VERILOG_DEFINES = -D KN_SYNTH_MACROS
export SDC_FILE = $(KN_SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# The descriptor and header queue (8 x 1,111 bits) maps to 25 fakeregfile_32x46 macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
