rtl/common/kd_ram_1r1w.v
rtl/common/kd_ram_tile.v
rtl/common/kd_ram_1r1w_sva.sv
dv/formal/ram/tb_fv_ram.sv
