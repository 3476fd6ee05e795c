dv/ram/fakeram7_256x32.v
dv/model/kd_model_pkg.sv
dv/tb/kd_tb_pkg.sv
dv/tb/kd_tb_kex_pkg.sv
dv/tb/kd_tb_channel.sv
dv/tb/kd_tb_client_gen.sv
dv/tb/kd_tb_client_sb.sv
dv/tb/kd_tb_line_src.sv
dv/tb/kd_tb_line_mon.sv
dv/tb/kd_tb_apb.sv
dv/tb/kd_tb_tests.sv
dv/tb/tb_otne.sv
dv/gl/kd_tb_known.sv
dv/gl/kd_tb_gl_ram_preload.sv
