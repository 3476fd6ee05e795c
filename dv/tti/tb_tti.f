+incdir+rtl/include
rtl/common/kd_secded_enc.v
rtl/common/kd_secded_dec.v
rtl/common/kd_ram_1p.v
rtl/common/kd_ram_tile.v
rtl/common/kd_ram_1p_sva.sv
-F rtl/tti/tti.f
-F rtl/tti/tti_sva.f
dv/tti/tb_tti.sv
