-F ../common/common.f
+incdir+../include
+incdir+.
kn_fsc_word_enc.v
kn_fsc_word_dec.v
kn_fsc_line_enc.v
kn_fsc_line_dec.v
kn_fsc_victim.v
kn_fsc_poison.v
kn_fsc_exec.v
kn_fsc_fq.v
kn_fsc_events.v
kn_fsc_rewrite.v
kn_fsc_insbuf.v
kn_fsc_merge.v
kn_fsc_tag.v
kn_fsc_sets.v
kn_fsc_state.v
kn_fsc_wr.v
kn_fsc_answer.v
kn_fsc_log.v
kn_fsc_ecc.v
kn_fsc_ram.v
kn_fsc_tag_ram.v
kn_fsc.v
../fex/kn_fex_hash.v
kn_flk_count.v
kn_flk_mux.v
kn_flk_match.v
kn_flk_wbuf.v
kn_flk_flags.v
kn_flk_age.v
kn_flk_slots.v
kn_flk_claims.v
kn_flk_return.v
kn_flk_ready.v
kn_flk.v
