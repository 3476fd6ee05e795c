-F common/common_sva.f
-F lrx/lrx_sva.f
-F ltx/ltx_sva.f
-F frm/frm_sva.f
-F fec/fec_sva.f
-F sec/sec_sva.f
-F ohp/ohp_sva.f
-F tcm/tcm_sva.f
-F tti/tti_sva.f
-F mgt/mgt_sva.f
-F kex/kex_sva.f
top/kd_otne_sva.sv
