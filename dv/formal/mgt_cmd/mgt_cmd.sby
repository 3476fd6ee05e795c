[tasks]
prove
resets
short_reset
short_reset_loss
cover

[options]
prove: mode prove
resets: mode prove
short_reset: mode prove
short_reset_loss: mode prove
cover: mode cover
cover: depth 90
multiclock on

[engines]
# A sequential sweep before PDR merges registers that stay equal from reset, which shortens the search.
prove: abc scorr; pdr
resets: abc scorr; pdr
short_reset: abc pdr
short_reset_loss: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -I. kd_sync2.v kd_xfer_hold.v kd_sync_bus.v kd_rst_sync.v kd_sync_event.v kd_mgt_regs.v kd_mgt_dp.v kd_mgt_cnt.v kd_mgt_kex.v kd_mgt.v kd_fv_mgt_cmd.sv --top kd_fv_mgt_cmd
resets: read_slang -I. kd_sync2.v kd_xfer_hold.v kd_sync_bus.v kd_rst_sync.v kd_sync_event.v kd_mgt_regs.v kd_mgt_dp.v kd_mgt_cnt.v kd_mgt_kex.v kd_mgt.v kd_fv_mgt_cmd.sv --top kd_fv_mgt_cmd -G MID_RESETS=1
short_reset: read_slang -I. kd_sync2.v kd_xfer_hold.v kd_sync_bus.v kd_rst_sync.v kd_sync_event.v kd_mgt_regs.v kd_mgt_dp.v kd_mgt_cnt.v kd_mgt_kex.v kd_mgt.v kd_fv_mgt_cmd.sv --top kd_fv_mgt_cmd -G MID_RESETS=1 -G RESET_STEPS=4
short_reset_loss: read_slang -I. kd_sync2.v kd_xfer_hold.v kd_sync_bus.v kd_rst_sync.v kd_sync_event.v kd_mgt_regs.v kd_mgt_dp.v kd_mgt_cnt.v kd_mgt_kex.v kd_mgt.v kd_fv_mgt_cmd.sv --top kd_fv_mgt_cmd -G MID_RESETS=1 -G RESET_STEPS=4 -G DELIVERY_ONLY=1 -G DELIVER_CYCLES=40
cover: read_slang -I. kd_sync2.v kd_xfer_hold.v kd_sync_bus.v kd_rst_sync.v kd_sync_event.v kd_mgt_regs.v kd_mgt_dp.v kd_mgt_cnt.v kd_mgt_kex.v kd_mgt.v kd_fv_mgt_cmd.sv --top kd_fv_mgt_cmd
prep -top kd_fv_mgt_cmd

[files]
../../../rtl/include/kd_regs.vh
../../../rtl/include/kd_frame.vh
../../../rtl/include/kd_sec.vh
../../../rtl/include/kd_kex.vh
../../../rtl/common/kd_sync2.v
../../../rtl/common/kd_xfer_hold.v
../../../rtl/common/kd_sync_bus.v
../../../rtl/common/kd_rst_sync.v
../../../rtl/common/kd_sync_event.v
../../../rtl/mgt/kd_mgt_regs.v
../../../rtl/mgt/kd_mgt_dp.v
../../../rtl/mgt/kd_mgt_cnt.v
../../../rtl/mgt/kd_mgt_kex.v
../../../rtl/mgt/kd_mgt.v
kd_fv_mgt_cmd.sv
