+define+KD_RAM_MACROS
dv/ram/fakeram7_256x32.v
-f dv/fec/tb_fdec.f
rtl/common/kd_ram_1r1w_sva.sv
