+define+KD_RAM_MACROS
dv/ram/fakeregfile_128x64.v
-f dv/sec/tb_sec.f
