+incdir+rtl/include
-F rtl/common/common.f
rtl/sec/kd_aes_sbox.v
rtl/sec/kd_aes_round.v
-F rtl/kex/kex.f
-F rtl/common/common_sva.f
-F rtl/kex/kex_sva.f
dv/kex_smoke/tb_kex_smoke.sv
dv/formal/kex_queue/kd_fv_kex_queue_sva.sv
