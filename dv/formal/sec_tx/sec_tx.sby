[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -I. kd_secded_enc.v kd_secded_dec.v kd_ram_1r1w.v kd_ram_tile.v kd_sec_dly.v kd_sec_tx_aad.v kd_sec_tx.v kd_fv_sec_tx.sv --top kd_fv_sec_tx
prep -top kd_fv_sec_tx
flatten
memory_map
opt -fast
opt_clean

[files]
../../../rtl/include/kd_sec_defs.vh
../../../rtl/include/kd_frame.vh
../../../rtl/include/kd_word.vh
../../../rtl/include/kd_sec.vh
../../../rtl/include/kd_aes.vh
../../../rtl/include/kd_sec_map.vh
../../../rtl/common/kd_secded_enc.v
../../../rtl/common/kd_secded_dec.v
../../../rtl/common/kd_ram_1r1w.v
../../../rtl/common/kd_ram_tile.v
../../../rtl/sec/kd_sec_dly.v
../../../rtl/sec/kd_sec_tx_aad.v
../../../rtl/sec/kd_sec_tx.v
kd_fv_sec_tx.sv
