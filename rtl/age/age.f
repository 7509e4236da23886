-F ../common/common.f
+incdir+../include
+incdir+../fex
+incdir+.
../fex/kn_fex_hash.v
kn_age_walk.v
kn_age_scrub_port.v
kn_age.v
