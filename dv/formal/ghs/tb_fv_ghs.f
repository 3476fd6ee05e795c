+incdir+rtl/include
rtl/sec/kd_ghs_mul.v
rtl/sec/kd_ghs_pow.v
rtl/sec/kd_ghs.v
dv/formal/ghs/tb_fv_ghs.sv
dv/formal/ghs/kd_fv_ghs_sva.sv
