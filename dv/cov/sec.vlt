`verilator_config

// The security controllers stay classes of their own, so that they are compiled with optimization.
// Inlined into tb_sec, which compile.mk builds without optimization, they made the runs of this
// bench about 1.5 times as long.
no_inline -module "tb_*"
no_inline -module "kd_sec_tx"
no_inline -module "kd_sec_rx"
