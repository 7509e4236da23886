-F ../common/common.f
+incdir+../include
+incdir+.
kn_ord.v
kn_fmo_edit.v
kn_fmo.v
kn_tx_stream.v
kn_tx.v
