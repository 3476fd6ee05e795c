rtl/common/kd_ram_1r1w.v
rtl/common/kd_ram_tile.v
rtl/common/kd_ram_1r1w_sva.sv
dv/ram/fakeram7_256x32.v
dv/ram/tb_ram.sv
