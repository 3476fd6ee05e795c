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
read_slang -I. kd_kex_queue.v kd_fv_kex_queue.sv --top kd_fv_kex_queue
prep -top kd_fv_kex_queue
flatten
memory_map
opt -fast
opt_clean

[files]
../../../rtl/include/kd_kex.vh
../../../rtl/kex/kd_kex_queue.v
kd_fv_kex_queue.sv
