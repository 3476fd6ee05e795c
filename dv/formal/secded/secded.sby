[tasks]
d16
d64
d70

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
d16: read_slang kd_secded_enc.v kd_secded_dec.v kd_fv_secded.sv --top kd_fv_secded -G DATA_W=16 -G CHECK_W=6
d64: read_slang kd_secded_enc.v kd_secded_dec.v kd_fv_secded.sv --top kd_fv_secded -G DATA_W=64 -G CHECK_W=8 -G ERROR_DATA=0
d70: read_slang kd_secded_enc.v kd_secded_dec.v kd_fv_secded.sv --top kd_fv_secded -G DATA_W=70 -G CHECK_W=8 -G ERROR_DATA=0
prep -top kd_fv_secded

[files]
../../../rtl/common/kd_secded_enc.v
../../../rtl/common/kd_secded_dec.v
kd_fv_secded.sv
