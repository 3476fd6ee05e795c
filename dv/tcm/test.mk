# TCM unit tests

TESTS += test-tcm

test-tcm: model-lib
	$(call kd_sim,dv/tcm/tb_tcm.f,tb_tcm,1,+SEED=1,$(BUILD)/tcm/tcm.log)
	$(call kd_sim,dv/tcm/tb_tcm.f,tb_tcm,5,+SEED=5,$(BUILD)/tcm/tcm_seed5.log)
	$(call kd_sim,dv/tcm/tb_tcm.f,tb_tcm,2,+SEED=2,$(BUILD)/tcm/tcm_seed2.log)
