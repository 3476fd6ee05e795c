+incdir+rtl/include
dv/model/kd_model_pkg.sv
rtl/common/kd_ram_1r1w.v
rtl/common/kd_ram_tile.v
rtl/common/kd_secded_enc.v
rtl/common/kd_secded_dec.v
rtl/fec/kd_fdec_synd.v
rtl/fec/kd_fdec_bm.v
rtl/fec/kd_fdec_chk.v
rtl/fec/kd_fdec_corr.v
rtl/fec/kd_fdec.v
rtl/fec/kd_fdec_sva.sv
dv/fec/tb_fdec.sv
