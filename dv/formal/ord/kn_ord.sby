[tasks]
prove4
prove8

[options]
prove4: mode prove
prove8: mode prove

[engines]
prove4: abc pdr
prove8: abc pdr

[script]
prove4: read_slang --top kn_ord_formal -G SEQ_W=2 -F ord_formal.f
prove8: read_slang --top kn_ord_formal -G SEQ_W=3 -F ord_formal.f
prep -top kn_ord_formal
flatten
memory_map
opt -full

[files]
ord_formal.f
../../../rtl/ord/kn_ord.v
../../../rtl/ord/kn_ord_defs.vh
../../../rtl/common/kn_ram_sp.v
../../../rtl/common/kn_fifo.v
../../../rtl/common/kn_ram_1r1w.v
../../../rtl/common/kn_fakeram_table.vh
../../../rtl/include/kn_defs.vh
../../../rtl/include/kn_params.vh
../../../rtl/include/kn_codes.vh
../../../rtl/include/kn_fields.vh
../../../rtl/include/kn_regs.vh
kn_ord_formal.sv
