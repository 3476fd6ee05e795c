+define+KD_DPI_FIXED
+incdir+dv/model
--timescale 1ns/1ps
--x-assign fast
--x-initial unique
-Wno-fatal
-Wno-lint
-Wno-style
-Wno-TIMESCALEMOD
