# trail trace unit against the testbench's own model of the tables, acceptance and TIM

TTI_TESTS := basic accept tim validity inject window mfas_jump

TESTS += test-tti

test-tti: $(addprefix test-tti-,$(TTI_TESTS)) test-tti-basic-frame408

# the RAM starts from random values, as the macros do at power-up
test-tti-%:
	$(call kd_sim,dv/tti/tb_tti.f,tb_tti,1,+TEST=$* $(call kd_rand_init,1,kd_tti),$(BUILD)/tti/$*.log)

# frames at the spacing of the datapath, 408 cycles
test-tti-basic-frame408:
	$(call kd_sim,dv/tti/tb_tti.f,tb_tti,2,+TEST=basic +PERIOD=408 $(call kd_rand_init,2,kd_tti),$(BUILD)/tti/basic_frame408.log)
