-F ../common/common.f
+incdir+../include
+incdir+.
kn_mtr_front.v
kn_mtr_rate.v
kn_mtr_bucket.v
kn_mtr_word_dec.v
kn_mtr_row_enc.v
kn_mtr.v
