dv/model/kd_model_pkg.sv
dv/tb/kd_tb_pkg.sv
dv/tb/kd_tb_kex_pkg.sv
dv/tb/kd_tb_channel.sv
dv/tb/kd_tb_line_src.sv
dv/tb/kd_tb_line_mon.sv
dv/tb/tb_line_check.sv
