[tasks]
pointer cut
slot cut
word cut
word_cover cut
whole_cover

[options]
pointer: mode prove
pointer: depth 3
slot: mode prove
slot: depth 3
word: mode prove
word: depth 3
word_cover: mode cover
word_cover: depth 10
whole_cover: mode cover
whole_cover: depth 20

[engines]
smtbmc yices

[script]
pointer: read_slang -I. kd_secded_enc.v kd_secded_dec.v kd_prbs31_chk.v kd_fv_lrx_lane.sv kd_fv_lrx_lock.sv kd_fv_lrx_deskew_cut.sv kd_lrx_reorder.v kd_lrx.v kd_fv_lrx.sv --top kd_fv_lrx -G PART=1
slot: read_slang -I. kd_secded_enc.v kd_secded_dec.v kd_prbs31_chk.v kd_fv_lrx_lane.sv kd_fv_lrx_lock.sv kd_fv_lrx_deskew_cut.sv kd_lrx_reorder.v kd_lrx.v kd_fv_lrx.sv --top kd_fv_lrx -G PART=2
word: read_slang -I. kd_secded_enc.v kd_secded_dec.v kd_prbs31_chk.v kd_fv_lrx_lane.sv kd_fv_lrx_lock.sv kd_fv_lrx_deskew_cut.sv kd_lrx_reorder.v kd_lrx.v kd_fv_lrx.sv --top kd_fv_lrx -G PART=3
word_cover: read_slang -I. kd_secded_enc.v kd_secded_dec.v kd_prbs31_chk.v kd_fv_lrx_lane.sv kd_fv_lrx_lock.sv kd_fv_lrx_deskew_cut.sv kd_lrx_reorder.v kd_lrx.v kd_fv_lrx.sv --top kd_fv_lrx -G PART=3
whole_cover: read_slang -I. kd_secded_enc.v kd_secded_dec.v kd_prbs31_chk.v kd_fv_lrx_ram.sv kd_fv_lrx_lane.sv kd_fv_lrx_lock.sv kd_lrx_deskew.v kd_lrx_reorder.v kd_lrx.v kd_fv_lrx.sv --top kd_fv_lrx -G PART=0
prep -top kd_fv_lrx
flatten
setundef -undriven -anyconst w:lane_q w:pos_q w:*.other_q w:*.watch w:*.u_lane.lane_id w:*.u_lane.offset w:*.u_lane.offset_addr w:*.u_lock.read_offset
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
../../../rtl/common/kd_secded_enc.v
../../../rtl/common/kd_secded_dec.v
../../../rtl/common/kd_prbs31_chk.v
../../../rtl/lrx/kd_lrx_reorder.v
../../../rtl/lrx/kd_lrx.v
kd_fv_lrx_lane.sv
kd_fv_lrx_lock.sv
kd_fv_lrx_deskew_cut.sv
kd_fv_lrx.sv
whole_cover: ../../../rtl/lrx/kd_lrx_deskew.v
whole_cover: kd_fv_lrx_ram.sv
