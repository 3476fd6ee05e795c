[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -I. kd_secded_enc.v kd_secded_dec.v kd_ram_1r1w.v kd_ram_tile.v kd_fv_fdec_synd.sv kd_fv_fdec_bm.sv kd_fdec_chk.v kd_fdec_corr.v kd_fdec.v kd_fv_fdec_roots.sv kd_fv_fdec.sv --top kd_fv_fdec
prep -top kd_fv_fdec
flatten
opt -full
# Only the selects and parallel muxes go to gates, where setundef frees their undefined bits.
# Mapping the whole design cost more than the proof itself.
techmap -map +/techmap.v t:$shiftx t:$pmux
opt -fast
setundef -anyseq

[files]
../../../rtl/include/kd_frame.vh
../../../rtl/include/kd_word.vh
../../../rtl/include/kd_fec.vh
../../../rtl/common/kd_secded_enc.v
../../../rtl/common/kd_secded_dec.v
../../../rtl/common/kd_ram_1r1w.v
../../../rtl/common/kd_ram_tile.v
../../../rtl/fec/kd_fdec_chk.v
../../../rtl/fec/kd_fdec_corr.v
../../../rtl/fec/kd_fdec.v
kd_fv_fdec_synd.sv
kd_fv_fdec_bm.sv
kd_fv_fdec_roots.sv
kd_fv_fdec.sv
