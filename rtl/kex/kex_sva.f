kd_kex_sva.sv
