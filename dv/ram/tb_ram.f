rtl/common/kd_ram_1r1w.v
dv/ram/fakeram7_256x32.v
dv/ram/tb_ram.sv
