kd_sec_dly.v
kd_sec_tx_aad.v
kd_sec_tx.v
kd_sec_rx_assoc.v
kd_sec_rx.v
-F aes.f
