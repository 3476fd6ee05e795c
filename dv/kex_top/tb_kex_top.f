+incdir+rtl/include
-F rtl/kd_otne.f
-F rtl/kd_otne_sva.f
dv/kex_top/tb_kex_top.sv
