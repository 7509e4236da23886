+incdir+.
kn_ram_sp.v
kn_ram_1r1w.v
kn_secded_enc.v
kn_secded_dec.v
kn_fifo.v
kn_arb_rr.v
kn_pick.v
kn_rst_sync.v
