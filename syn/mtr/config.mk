# kn_mtr in the ASAP7 reference flow

KN_RTL_DIR ?= $(abspath $(dir $(DESIGN_CONFIG))../../rtl)

export PLATFORM = asap7
export DESIGN_NAME = kn_mtr
export DESIGN_NICKNAME = kn_mtr

export VERILOG_FILES = $(addprefix $(KN_RTL_DIR)/common/,kn_ram_sp.v kn_ram_sp_macro.v \
                         kn_secded_enc.v kn_secded_dec.v) \
                       $(addprefix $(KN_RTL_DIR)/mtr/,kn_mtr_front.v kn_mtr_rate.v kn_mtr_bucket.v \
                         kn_mtr_word_dec.v kn_mtr_row_enc.v kn_mtr.v)
export VERILOG_INCLUDE_DIRS = $(KN_RTL_DIR)/include $(KN_RTL_DIR)/common $(KN_RTL_DIR)/mtr
export VERILOG_DEFINES = -D KN_SYNTH_MACROS
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG)))/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# The meter rows (16,384 x 288 bits) map to eight banks of eight 2048x39 macros, and the
# journal (256 x 20 bits) to four 64x20 macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef $(PLATFORM_DIR)/lef/fakeram_64x20.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib $(PLATFORM_DIR)/lib/NLDM/fakeram_64x20.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.5
