+incdir+rtl/include
rtl/common/kd_ram_1r1w.v
rtl/common/kd_ram_tile.v
rtl/common/kd_secded_enc.v
rtl/common/kd_secded_dec.v
rtl/common/kd_prbs31_gen.v
rtl/common/kd_prbs31_chk.v
-F rtl/ltx/ltx.f
-F rtl/ltx/ltx_sva.f
-F rtl/lrx/lrx.f
-F rtl/lrx/lrx_sva.f
dv/ltx/tb_ltx_lrx.sv
