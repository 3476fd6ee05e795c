+incdir+include
-F common/common.f
-F lrx/lrx.f
-F ltx/ltx.f
-F frm/frm.f
-F fec/fec.f
-F sec/sec.f
-F ohp/ohp.f
-F tcm/tcm.f
-F tti/tti.f
-F mgt/mgt.f
-F kex/kex.f
top/kd_otne.v
