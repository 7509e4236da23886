# kn_eng in the ASAP7 reference flow

KN_RTL_DIR ?= $(abspath $(dir $(DESIGN_CONFIG))../../rtl)

export PLATFORM = asap7
export DESIGN_NAME = kn_eng
export DESIGN_NICKNAME = kn_eng

export VERILOG_FILES = $(addprefix $(KN_RTL_DIR)/common/,kn_ram_sp.v kn_ram_sp_macro.v kn_ram_1r1w.v \
                         kn_ram_1r1w_macro.v) \
                       $(addprefix $(KN_RTL_DIR)/eng/,kn_eng_decode.v kn_eng_alu.v kn_eng_mul.v \
                         kn_eng_div.v kn_eng_bank.v kn_eng_threads.v kn_eng_memory.v kn_eng.v)
export VERILOG_INCLUDE_DIRS = $(KN_RTL_DIR)/include $(KN_RTL_DIR)/common $(KN_RTL_DIR)/eng
export VERILOG_DEFINES = -D KN_SYNTH_MACROS
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG)))/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# imem and dmem map to one 2048x39 macro each
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
