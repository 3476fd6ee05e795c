[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. kd_tti_seq.v kd_fv_tti_seq.sv --top kd_fv_tti_seq
prep -top kd_fv_tti_seq
flatten
memory_map
opt -fast
techmap -map +/techmap.v t:$shiftx
setundef -anyseq
opt_clean

[files]
../../../rtl/include/kd_tti.vh
../../../rtl/tti/kd_tti_seq.v
kd_fv_tti_seq.sv
