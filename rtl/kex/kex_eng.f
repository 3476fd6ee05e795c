kd_kex_aes.v
kd_kex_ghash.v
kd_kex_eng.v
