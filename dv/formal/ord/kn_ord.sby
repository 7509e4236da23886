[tasks]
prove4
prove8

[options]
mode prove

[engines]
abc pdr

[script]
prove4: read_slang --top kn_ord_formal -G SEQ_W=2 -I. kn_ram_sp.v kn_ram_1r1w.v kn_fifo.v kn_ord.v kn_ord_formal.sv
prove8: read_slang --top kn_ord_formal -G SEQ_W=3 -I. kn_ram_sp.v kn_ram_1r1w.v kn_fifo.v kn_ord.v kn_ord_formal.sv
prep -top kn_ord_formal
flatten
memory_map
opt -full

[files]
${KN_RTL_DIR}/ord/kn_ord.v
${KN_RTL_DIR}/ord/kn_ord_defs.vh
${KN_RTL_DIR}/common/kn_ram_sp.v
${KN_RTL_DIR}/common/kn_fifo.v
${KN_RTL_DIR}/common/kn_ram_1r1w.v
${KN_RTL_DIR}/common/kn_fakeram_table.vh
${KN_RTL_DIR}/include/kn_defs.vh
${KN_RTL_DIR}/include/kn_params.vh
${KN_RTL_DIR}/include/kn_codes.vh
${KN_RTL_DIR}/include/kn_fields.vh
${KN_RTL_DIR}/include/kn_regs.vh
${KN_FORMAL_DIR}/kn_ord_formal.sv
