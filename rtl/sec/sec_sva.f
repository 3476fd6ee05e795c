kd_sec_dly_sva.sv
kd_sec_tx_sva.sv
kd_sec_rx_assoc_sva.sv
kd_sec_rx_sva.sv
-F aes_sva.f
