+define+KD_RAM_MACROS
dv/ram/fakeram7_256x32.v
-f dv/sec/tb_sec.f
rtl/common/kd_ram_1r1w_sva.sv
