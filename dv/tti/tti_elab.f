+incdir+rtl/include
rtl/common/kd_secded_enc.v
rtl/common/kd_secded_dec.v
rtl/common/kd_ram_1p.v
rtl/common/kd_ram_tile.v
-F rtl/tti/tti.f
