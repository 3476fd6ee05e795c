kd_kex_fcs.v
kd_kex_mem.v
kd_kex_txf.v
kd_kex_rxf.v
kd_kex_queue.v
kd_kex_port.v
kd_kex_slots.v
kd_kex_keys.v
kd_kex_cnt.v
kd_kex_regs.v
-F kex_eng.f
kd_kex.v
