[tasks]
bmc
deskew
cover

[options]
bmc: mode bmc
bmc: depth 150
bmc: timeout 7200
deskew: mode bmc
deskew: depth 150
deskew: timeout 7200
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
deskew: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -I. kd_secded_enc.v kd_secded_dec.v kd_prbs31_chk.v kd_fv_lrx_ram.sv kd_fv_lrx_lane.sv kd_fv_lrx_lock.sv kd_lrx_deskew.v kd_lrx_reorder.v kd_lrx.v kd_fv_lrx.sv --top kd_fv_lrx
cover: read_slang -I. kd_secded_enc.v kd_secded_dec.v kd_prbs31_chk.v kd_fv_lrx_ram.sv kd_fv_lrx_lane.sv kd_fv_lrx_lock.sv kd_lrx_deskew.v kd_lrx_reorder.v kd_lrx.v kd_fv_lrx.sv --top kd_fv_lrx
deskew: read_slang -I. kd_secded_enc.v kd_secded_dec.v kd_prbs31_chk.v kd_fv_lrx_ram.sv kd_fv_lrx_lane.sv kd_fv_lrx_lock.sv kd_lrx_deskew.v kd_lrx_reorder.v kd_lrx.v kd_fv_lrx.sv --top kd_fv_lrx -G CHECK_PLACE=0
prep -top kd_fv_lrx
flatten
setundef -undriven -anyconst w:lane_q w:pos_q w:*.watch w:*.u_lane.lane_id w:*.u_lane.offset w:*.u_lane.offset_addr w:*.u_lock.read_offset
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
../../../rtl/lrx/kd_lrx_deskew.v
../../../rtl/lrx/kd_lrx_reorder.v
../../../rtl/lrx/kd_lrx.v
kd_fv_lrx_ram.sv
kd_fv_lrx_lane.sv
kd_fv_lrx_lock.sv
kd_fv_lrx.sv
