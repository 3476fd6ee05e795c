+incdir+rtl/include
+incdir+dv/sec
dv/model/kd_model_pkg.sv
rtl/common/kd_ram_1r1w.v
rtl/common/kd_ram_tile.v
rtl/common/kd_secded_enc.v
rtl/common/kd_secded_dec.v
rtl/sec/kd_sec_dly.v
rtl/sec/kd_sec_tx_aad.v
rtl/sec/kd_sec_tx.v
rtl/sec/kd_sec_rx_assoc.v
rtl/sec/kd_sec_rx.v
dv/sec/tb_sec_aes.sv
dv/sec/tb_sec_ghs.sv
dv/sec/tb_sec.sv
rtl/sec/kd_sec_dly_sva.sv
rtl/sec/kd_sec_tx_sva.sv
rtl/sec/kd_sec_rx_assoc_sva.sv
rtl/sec/kd_sec_rx_sva.sv
