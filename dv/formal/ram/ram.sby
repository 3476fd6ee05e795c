[tasks]
prove
buffer2
cover

[options]
prove: mode prove
buffer2: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
buffer2: abc pdr
cover: smtbmc yices

[script]
prove: read_slang kd_ram_1r1w.v kd_ram_tile.v kd_fv_ram.sv --top kd_fv_ram
buffer2: read_slang kd_ram_1r1w.v kd_ram_tile.v kd_fv_ram.sv --top kd_fv_ram -G BUFFER=2
cover: read_slang kd_ram_1r1w.v kd_ram_tile.v kd_fv_ram.sv --top kd_fv_ram
prep -top kd_fv_ram
flatten
setundef -undriven -anyconst w:watch
memory_map
opt -fast
opt_clean

[files]
../../../rtl/common/kd_ram_1r1w.v
../../../rtl/common/kd_ram_tile.v
kd_fv_ram.sv
