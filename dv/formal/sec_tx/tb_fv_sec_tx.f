+incdir+rtl/include
rtl/sec/kd_sec_tx_aad.v
rtl/sec/kd_sec_tx.v
dv/formal/sec_tx/tb_fv_sec_tx.sv
dv/formal/sec_tx/kd_fv_sec_tx_sva.sv
