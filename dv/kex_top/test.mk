# key-exchange channel through the whole block, in near-end loopback

TESTS += test-kex-top

test-kex-top: model-lib
	$(call kd_sim,dv/kex_top/tb_kex_top.f,tb_kex_top,1,,$(BUILD)/kex_top/kex_top.log)
