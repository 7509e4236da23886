-F ../common/common.f
+incdir+../include
+incdir+.
kn_eng_decode.v
kn_eng_alu.v
kn_eng_mul.v
kn_eng_div.v
kn_eng_bank.v
kn_eng_threads.v
kn_eng_memory.v
kn_eng.v
kn_cluster.v
