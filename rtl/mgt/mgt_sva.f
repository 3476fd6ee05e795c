kd_mgt_sva.sv
kd_mgt_cnt_sva.sv
kd_mgt_kex_sva.sv
kd_mgt_rdc_sva.sv
