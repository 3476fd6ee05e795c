+incdir+rtl/include
rtl/kex/kd_kex_regs.v
rtl/kex/kd_kex_keys.v
dv/formal/kex_keys/tb_fv_kex_keys.sv
dv/formal/kex_keys/kd_fv_kex_keys_sva.sv
