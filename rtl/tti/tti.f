kd_tti.v
