+define+KD_RAM_MACROS
dv/ram/fakeram7_256x32.v
-f dv/lrx/tb_lrx.f
rtl/common/kd_ram_1r1w_sva.sv
