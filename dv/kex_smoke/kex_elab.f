+incdir+rtl/include
rtl/common/kd_secded_enc.v
rtl/common/kd_secded_dec.v
rtl/common/kd_ram_tile.v
rtl/common/kd_ram_1p.v
rtl/sec/kd_aes_sbox.v
rtl/sec/kd_aes_round.v
-F rtl/kex/kex.f
