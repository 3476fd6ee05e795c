kd_tti_seq.v
kd_tti_accept.v
kd_tti_win.v
kd_tti.v
