+define+KN_SYNTH_MACROS
-F common.f
kn_ram_sp_macro.v
kn_ram_1r1w_macro.v
