+incdir+../include
+incdir+../common
+incdir+.
../common/kn_ram_1r1w.v
../common/kn_fifo.v
kn_fex_decode.v
kn_fex_merge.v
kn_fex_loop.v
kn_fex_hash.v
kn_fex_post.v
kn_fex.v
