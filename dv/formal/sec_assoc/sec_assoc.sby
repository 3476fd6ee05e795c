[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 80

[engines]
# Bitwuzla closes the induction faster, but yices finds the 43-step covers several times sooner.
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I. kd_sec_rx_assoc.v kd_fv_sec_assoc.sv --top kd_fv_sec_assoc
prep -top kd_fv_sec_assoc
flatten
opt_clean

[files]
../../../rtl/include/kd_sec_defs.vh
../../../rtl/include/kd_frame.vh
../../../rtl/include/kd_word.vh
../../../rtl/include/kd_sec.vh
../../../rtl/include/kd_sec_map.vh
../../../rtl/sec/kd_sec_rx_assoc.v
kd_fv_sec_assoc.sv
