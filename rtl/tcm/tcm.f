kd_tcm_persist.v
kd_tcm_tx.v
kd_tcm_rx.v
kd_tcm_lvl_rx.v
kd_tcm_dm.v
kd_tcm.v
