+incdir+rtl/include
-F rtl/tcm/tcm.f
dv/tcm/tb_tcm.sv
-F rtl/tcm/tcm_sva.f
