kn_fifo_chk.sv
kn_arb_rr_chk.sv
kn_ram_sp_chk.sv
kn_common_bind.sv
