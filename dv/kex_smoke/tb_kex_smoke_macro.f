+define+KD_RAM_MACROS
dv/ram/fakeram7_256x32.v
-f dv/kex_smoke/tb_kex_smoke.f
