[tasks]
lane0 lane
lane19 lane
cover

[options]
lane: mode prove
lane: depth 4
cover: mode cover
cover: depth 12

[engines]
cover: smtbmc yices
lane: smtbmc yices

[script]
~lane19: read_slang -I. kd_secded_enc.v kd_secded_dec.v kd_fv_lrx_ram.sv kd_lrx_deskew.v kd_fv_lrx_deskew.sv --top kd_fv_lrx_deskew
lane19: read_slang -I. kd_secded_enc.v kd_secded_dec.v kd_fv_lrx_ram.sv kd_lrx_deskew.v kd_fv_lrx_deskew.sv --top kd_fv_lrx_deskew -G LANE=19
prep -top kd_fv_lrx_deskew
flatten
setundef -undriven -anyconst w:addr_q w:*.watch
setundef -undriven -anyseq
opt -full
# Only the selects and parallel muxes go to gates, where setundef frees their undefined bits.
# Mapping the whole design cost more than the proof itself.
techmap -map +/techmap.v t:$shiftx t:$pmux
opt -fast
setundef -anyseq

[files]
../../../rtl/include/kd_frame.vh
../../../rtl/include/kd_lrx.vh
../../../rtl/common/kd_secded_enc.v
../../../rtl/common/kd_secded_dec.v
../../../rtl/lrx/kd_lrx_deskew.v
../lrx/kd_fv_lrx_ram.sv
kd_fv_lrx_deskew.sv
