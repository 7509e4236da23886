+incdir+../include
+incdir+../common
+incdir+.
../common/kn_ram_sp.v
../common/kn_ram_1r1w.v
../common/kn_fifo.v
../common/kn_arb_rr.v
../common/kn_pick.v
../fex/kn_fex_hash.v
kn_dsp_lock.v
kn_dsp_retire.v
kn_dsp_dispatch.v
kn_dsp_partner.v
kn_dsp_age.v
kn_dsp_pool.v
kn_dsp_insert.v
kn_dsp_entry.v
kn_dsp_handoff.v
kn_dsp.v
