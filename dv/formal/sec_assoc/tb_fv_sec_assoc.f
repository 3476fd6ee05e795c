+incdir+rtl/include
rtl/sec/kd_sec_rx_assoc.v
dv/formal/sec_assoc/tb_fv_sec_assoc.sv
dv/formal/sec_assoc/kd_fv_sec_assoc_sva.sv
