kd_ram_1r1w_sva.sv
