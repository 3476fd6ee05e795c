[tasks]
prove
short_gap
cover

[options]
prove: mode prove
prove: depth 6
short_gap: mode bmc
short_gap: depth 40
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
prove: read_slang -I. kd_ghs_mul.v kd_fv_ghs_pow.sv kd_ghs.v kd_fv_ghs.sv --top kd_fv_ghs
cover: read_slang -I. kd_ghs_mul.v kd_fv_ghs_pow.sv kd_ghs.v kd_fv_ghs.sv --top kd_fv_ghs
short_gap: read_slang -I. kd_ghs_mul.v kd_fv_ghs_pow.sv kd_ghs.v kd_fv_ghs.sv --top kd_fv_ghs -G START_GAP=2
prep -top kd_fv_ghs
flatten
memory_map
opt -fast
opt_clean
short_gap: chformal -remove c:h_*

[files]
../../../rtl/include/kd_frame.vh
../../../rtl/include/kd_sec.vh
../../../rtl/include/kd_aes.vh
../../../rtl/sec/kd_ghs_mul.v
../../../rtl/sec/kd_ghs.v
kd_fv_ghs_pow.sv
kd_fv_ghs.sv
