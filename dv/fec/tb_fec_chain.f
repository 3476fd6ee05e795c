+incdir+rtl/include
dv/model/kd_model_pkg.sv
rtl/common/kd_ram_1r1w.v
rtl/common/kd_ram_tile.v
rtl/common/kd_secded_enc.v
rtl/common/kd_secded_dec.v
-F rtl/fec/fec.f
-F rtl/fec/fec_sva.f
dv/fec/tb_fec_chain.sv
