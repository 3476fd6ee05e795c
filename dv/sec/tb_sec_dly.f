+incdir+rtl/include
rtl/common/kd_ram_1r1w.v
rtl/common/kd_ram_tile.v
rtl/common/kd_secded_enc.v
rtl/common/kd_secded_dec.v
rtl/sec/kd_sec_dly.v
rtl/sec/kd_sec_dly_sva.sv
dv/sec/tb_sec_dly.sv
