+incdir+rtl/include
+incdir+dv/kex
dv/model/kd_model_pkg.sv
-F rtl/common/common.f
rtl/sec/kd_aes_sbox.v
rtl/sec/kd_aes_round.v
-F rtl/kex/kex.f
-F rtl/common/common_sva.f
-F rtl/kex/kex_sva.f
dv/kex/tb_kex.sv
