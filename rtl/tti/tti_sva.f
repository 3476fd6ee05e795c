kd_tti_sva.sv
