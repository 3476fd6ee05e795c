[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
prove: timeout 3600
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -I. kd_secded_enc.v kd_secded_dec.v kd_prbs31_chk.v kd_fv_lrx_lane.sv kd_fv_lrx_lock.sv kd_fv_lrx_deskew_cut.sv kd_lrx_reorder.v kd_lrx.v kd_fv_lrx_reorder.sv --top kd_fv_lrx_reorder
prep -top kd_fv_lrx_reorder
flatten
setundef -undriven -anyconst w:lane_q w:pos_q w:*.u_lane.lane_id w:*.u_lane.offset w:*.u_lane.offset_addr w:*.u_lock.read_offset
setundef -undriven -anyseq
opt -full
techmap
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
../lrx/kd_fv_lrx_lane.sv
../lrx/kd_fv_lrx_lock.sv
kd_fv_lrx_deskew_cut.sv
kd_fv_lrx_reorder.sv
