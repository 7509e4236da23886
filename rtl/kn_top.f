+incdir+include
+incdir+common
+incdir+rx
+incdir+fex
+incdir+dsp
+incdir+fsc
+incdir+eng
+incdir+mtr
+incdir+ord
+incdir+ctl
+incdir+age
common/kn_ram_sp.v
common/kn_ram_1r1w.v
common/kn_secded_enc.v
common/kn_secded_dec.v
common/kn_fifo.v
common/kn_arb_rr.v
common/kn_pick.v
common/kn_rst_sync.v
rx/kn_rx_sum.v
rx/kn_rx.v
rx/kn_pbuf_row_enc.v
rx/kn_pbuf_word_dec.v
rx/kn_pbuf_row_dec.v
rx/kn_pbuf_link_enc.v
rx/kn_pbuf_link_dec.v
rx/kn_pbuf_cells.v
rx/kn_pbuf_free.v
rx/kn_pbuf_err.v
rx/kn_pbuf.v
fex/kn_fex_decode.v
fex/kn_fex_merge.v
fex/kn_fex_loop.v
fex/kn_fex_hash.v
fex/kn_fex_post.v
fex/kn_fex.v
dsp/kn_dsp_lock.v
dsp/kn_dsp_retire.v
dsp/kn_dsp_dispatch.v
dsp/kn_dsp_partner.v
dsp/kn_dsp_age.v
dsp/kn_dsp_pool.v
dsp/kn_dsp_insert.v
dsp/kn_dsp_entry.v
dsp/kn_dsp_handoff.v
dsp/kn_dsp.v
fsc/kn_fsc_word_enc.v
fsc/kn_fsc_word_dec.v
fsc/kn_fsc_line_enc.v
fsc/kn_fsc_line_dec.v
fsc/kn_fsc_victim.v
fsc/kn_fsc_poison.v
fsc/kn_fsc_exec.v
fsc/kn_fsc_fq.v
fsc/kn_fsc_events.v
fsc/kn_fsc_rewrite.v
fsc/kn_fsc_insbuf.v
fsc/kn_fsc_merge.v
fsc/kn_fsc_tag.v
fsc/kn_fsc_sets.v
fsc/kn_fsc_state.v
fsc/kn_fsc_wr.v
fsc/kn_fsc_answer.v
fsc/kn_fsc_log.v
fsc/kn_fsc_ecc.v
fsc/kn_fsc_ram.v
fsc/kn_fsc_tag_ram.v
fsc/kn_fsc.v
fsc/kn_flk_count.v
fsc/kn_flk_mux.v
fsc/kn_flk_match.v
fsc/kn_flk_wbuf.v
fsc/kn_flk_flags.v
fsc/kn_flk_age.v
fsc/kn_flk_slots.v
fsc/kn_flk_claims.v
fsc/kn_flk_return.v
fsc/kn_flk_ready.v
fsc/kn_flk.v
eng/kn_eng_decode.v
eng/kn_eng_alu.v
eng/kn_eng_mul.v
eng/kn_eng_div.v
eng/kn_eng_bank.v
eng/kn_eng_threads.v
eng/kn_eng_memory.v
eng/kn_eng.v
eng/kn_cluster.v
mtr/kn_mtr_front.v
mtr/kn_mtr_rate.v
mtr/kn_mtr_bucket.v
mtr/kn_mtr_word_dec.v
mtr/kn_mtr_row_enc.v
mtr/kn_mtr.v
ord/kn_ord.v
ord/kn_fmo_edit.v
ord/kn_fmo.v
ord/kn_tx_stream.v
ord/kn_tx.v
ctl/kn_csr_axil.v
ctl/kn_csr_mtr.v
ctl/kn_csr_decode.v
ctl/kn_csr_cnt.v
ctl/kn_csr.v
ctl/kn_err.v
ctl/kn_hif.v
age/kn_age_walk.v
age/kn_age_scrub_port.v
age/kn_age.v
kn_top.v
