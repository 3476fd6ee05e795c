+incdir+rtl/include
rtl/sec/kd_aes_sbox.v
rtl/sec/kd_aes_round.v
-F rtl/kex/kex_eng.f
-F rtl/kex/kex_eng_sva.f
dv/kex_eng/tb_kex_eng.sv
