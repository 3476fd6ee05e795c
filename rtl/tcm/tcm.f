kd_tcm.v
