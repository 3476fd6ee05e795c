+define+KD_RAM_MACROS
dv/ram/fakeram7_256x32.v
-f dv/tti/tb_tti.f
