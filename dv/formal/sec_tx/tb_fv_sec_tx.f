+incdir+rtl/include
rtl/common/kd_secded_enc.v
rtl/common/kd_secded_dec.v
rtl/common/kd_ram_1r1w.v
rtl/common/kd_ram_tile.v
rtl/sec/kd_sec_dly.v
rtl/sec/kd_sec_tx_aad.v
rtl/sec/kd_sec_tx.v
dv/formal/sec_tx/tb_fv_sec_tx.sv
dv/formal/sec_tx/kd_fv_sec_tx_sva.sv
