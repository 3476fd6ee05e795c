kd_mgt_regs.v
kd_mgt_dp.v
kd_mgt_cnt.v
kd_mgt_kex.v
kd_mgt.v
