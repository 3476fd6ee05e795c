[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I. kd_kex_queue.v kd_kex_port.v kd_kex_slots.v kd_fv_kex_slots.sv --top kd_fv_kex_slots
prep -top kd_fv_kex_slots
flatten
memory_map
opt -fast
opt_clean

[files]
../../../rtl/include/kd_kex.vh
../../../rtl/kex/kd_kex_queue.v
../../../rtl/kex/kd_kex_port.v
../../../rtl/kex/kd_kex_slots.v
kd_fv_kex_slots.sv
