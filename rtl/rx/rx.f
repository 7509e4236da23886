-F ../common/common.f
+incdir+../include
+incdir+.
kn_rx_sum.v
kn_rx.v
kn_pbuf_row_enc.v
kn_pbuf_word_dec.v
kn_pbuf_row_dec.v
kn_pbuf_link_enc.v
kn_pbuf_link_dec.v
kn_pbuf_cells.v
kn_pbuf_free.v
kn_pbuf_err.v
kn_pbuf.v
