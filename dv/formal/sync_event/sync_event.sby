[tasks]
prove
resets
short_reset
cover

[options]
prove: mode prove
resets: mode prove
short_reset: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
# A sequential sweep before PDR merges registers that stay equal from reset, which shortens the search.
prove: abc scorr; pdr
resets: abc scorr; pdr
short_reset: abc pdr
cover: smtbmc yices

[script]
prove: read_slang kd_sync2.v kd_sync_event.v kd_fv_sync_event.sv --top kd_fv_sync_event
cover: read_slang kd_sync2.v kd_sync_event.v kd_fv_sync_event.sv --top kd_fv_sync_event
resets: read_slang kd_sync2.v kd_sync_event.v kd_fv_sync_event.sv --top kd_fv_sync_event -G MID_RESETS=1 -G RESET_STEPS=16 -G LAUNCH_CYCLES=30 -G IDLE_CYCLES=30
short_reset: read_slang kd_sync2.v kd_sync_event.v kd_fv_sync_event.sv --top kd_fv_sync_event -G MID_RESETS=1 -G RESET_STEPS=8 -G LAUNCH_CYCLES=30 -G IDLE_CYCLES=30
prep -top kd_fv_sync_event

[files]
../../../rtl/common/kd_sync2.v
../../../rtl/common/kd_sync_event.v
kd_fv_sync_event.sv
