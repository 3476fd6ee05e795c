kd_tcm_sva.sv
