# Units laid out by make pnr, with their clocks and reset inputs

PNR_UNITS := kd_lrx kd_ltx kd_frm kd_fenc kd_fdec kd_ohp kd_tcm kd_tti kd_aes kd_ghs kd_sec_tx kd_sec_rx kd_mgt kd_kex

PNR_CLOCKS = $(if $(filter kd_mgt,$(1)),clk pclk,$(if $(filter kd_kex,$(1)),pclk,clk))
PNR_RESETS = $(if $(filter kd_mgt,$(1)),rst_n presetn,$(if $(filter kd_kex,$(1)),presetn,rst_n))
