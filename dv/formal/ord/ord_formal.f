+incdir+.
kn_ram_sp.v
kn_ram_1r1w.v
kn_fifo.v
kn_ord.v
kn_ord_formal.sv
