[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I. kd_kex_regs.v kd_kex_keys.v kd_fv_kex_keys.sv --top kd_fv_kex_keys
prep -top kd_fv_kex_keys
flatten
opt -fast
opt_clean

[files]
../../../rtl/include/kd_kex.vh
../../../rtl/kex/kd_kex_regs.v
../../../rtl/kex/kd_kex_keys.v
kd_fv_kex_keys.sv
