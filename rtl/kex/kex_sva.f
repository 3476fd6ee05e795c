-F kex_eng_sva.f
kd_kex_sva.sv
