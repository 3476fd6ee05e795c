kd_kex_eng_sva.sv
