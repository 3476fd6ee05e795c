+incdir+rtl/include
rtl/common/kd_ram_1r1w.v
rtl/common/kd_ram_tile.v
rtl/common/kd_secded_enc.v
rtl/common/kd_secded_dec.v
rtl/common/kd_prbs31_chk.v
-F rtl/lrx/lrx.f
-F rtl/lrx/lrx_sva.f
dv/lrx/tb_lrx.sv
dv/formal/lrx/kd_fv_lrx_sva.sv
