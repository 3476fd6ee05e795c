[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -I. kd_lrx_reorder.v kd_fv_lrx_transpose.sv --top kd_fv_lrx_transpose
prep -top kd_fv_lrx_transpose
flatten
setundef -undriven -anyconst w:slot_q w:pos_q
setundef -undriven -anyseq
opt -full
# Only the selects and parallel muxes go to gates, where setundef frees their undefined bits.
# Mapping the whole design cost more than the proof itself.
techmap -map +/techmap.v t:$shiftx t:$pmux
opt -fast
setundef -anyseq

[files]
../../../rtl/include/kd_frame.vh
../../../rtl/include/kd_word.vh
../../../rtl/include/kd_lrx.vh
../../../rtl/lrx/kd_lrx_reorder.v
kd_fv_lrx_transpose.sv
