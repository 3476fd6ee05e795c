+incdir+rtl/include
rtl/common/kd_secded_enc.v
rtl/common/kd_secded_dec.v
rtl/common/kd_ram_1r1w.v
rtl/common/kd_ram_tile.v
dv/formal/fdec/kd_fv_fdec_synd.sv
dv/formal/fdec/kd_fv_fdec_bm.sv
rtl/fec/kd_fdec_chk.v
rtl/fec/kd_fdec_corr.v
rtl/fec/kd_fdec.v
rtl/fec/kd_fdec_sva.sv
dv/formal/fdec/kd_fv_fdec_roots.sv
dv/formal/fdec/kd_fv_fdec_sva.sv
dv/formal/fdec/tb_fv_fdec.sv
