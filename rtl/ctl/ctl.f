-F ../common/common.f
+incdir+../include
+incdir+.
kn_csr_axil.v
kn_csr_mtr.v
kn_csr_decode.v
kn_csr_cnt.v
kn_csr.v
kn_err.v
kn_hif.v
