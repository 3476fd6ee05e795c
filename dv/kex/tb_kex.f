+incdir+rtl/include
+incdir+dv/kex
dv/model/kd_model_pkg.sv
-F rtl/kex/kex.f
dv/kex/tb_kex.sv
-F rtl/kex/kex_sva.f
