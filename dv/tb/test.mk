# top-level tests: two instances back to back, every register starting from a random value

TESTS += test-tb-line-check test-tb-bypass test-tb-traffic test-tb-clean test-tb-latency test-tb-rotation test-tb-preset test-tb-dreset test-tb-zeroize test-tb-full-valid

test-tb-line-check: model-lib
	$(call kd_sim,dv/tb/tb_line_check.f,tb_line_check,1,,$(BUILD)/tb/line_check.log)

test-tb-bypass: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,4,+TEST=bypass $(call kd_rand_init,4,kd_otne),$(BUILD)/tb/bypass.log)

test-tb-traffic: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,1,+TEST=traffic $(call kd_rand_init,1,kd_otne),$(BUILD)/tb/traffic.log)

test-tb-clean: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,2,+TEST=clean $(call kd_rand_init,2,kd_otne),$(BUILD)/tb/clean.log)

test-tb-latency: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,3,+TEST=latency $(call kd_rand_init,3,kd_otne),$(BUILD)/tb/latency.log)

test-tb-rotation: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,5,+TEST=rotation $(call kd_rand_init,5,kd_otne),$(BUILD)/tb/rotation.log)

test-tb-preset: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,6,+TEST=preset $(call kd_rand_init,6,kd_otne),$(BUILD)/tb/preset.log)

test-tb-dreset: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,7,+TEST=dreset $(call kd_rand_init,7,kd_otne),$(BUILD)/tb/dreset.log)

test-tb-zeroize: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,8,+TEST=zeroize $(call kd_rand_init,8,kd_otne),$(BUILD)/tb/zeroize.log)

test-tb-full-valid: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,9,+TEST=clean +FULL_VALID $(call kd_rand_init,9,kd_otne),$(BUILD)/tb/full_valid.log)

# recovery from a lane cut, the return swept over the 16 frames of the SMF in two runs
TESTS += test-tb-recovery-low test-tb-recovery-high

test-tb-recovery-low: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,10,+TEST=recovery +PHASE_FIRST=0 +PHASE_COUNT=8 $(call kd_rand_init,10,kd_otne),$(BUILD)/tb/recovery_low.log)

test-tb-recovery-high: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,11,+TEST=recovery +PHASE_FIRST=8 +PHASE_COUNT=8 $(call kd_rand_init,11,kd_otne),$(BUILD)/tb/recovery_high.log)

# seeded fault campaign over both directions, every fault kind in each
TESTS += test-tb-campaign

test-tb-campaign: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,12,+TEST=campaign +FAULTS=40 $(call kd_rand_init,12,kd_otne),$(BUILD)/tb/campaign.log)

# the campaign on further seeds, outside make test (make -k -j2 campaign-seeds CAMPAIGN_SEEDS="...")
CAMPAIGN_SEEDS ?= 101 102 103 104
.PHONY: campaign-seeds
campaign-seeds: $(addprefix campaign-seed-,$(CAMPAIGN_SEEDS))

campaign-seed-%: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,$*,+TEST=campaign +FAULTS=40 $(call kd_rand_init,$*,kd_otne),$(BUILD)/tb/campaign_seed_$*.log)

# corner cases of the requirements, and the bring-up ladder
TESTS += test-tb-header-codeword test-tb-tag-codeword test-tb-mfas-codeword test-tb-mfas-jump test-tb-sof test-tb-bringup test-tb-skew test-tb-lof-switch

test-tb-header-codeword: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,13,+TEST=header-codeword $(call kd_rand_init,13,kd_otne),$(BUILD)/tb/header_codeword.log)

test-tb-tag-codeword: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,14,+TEST=tag-codeword $(call kd_rand_init,14,kd_otne),$(BUILD)/tb/tag_codeword.log)

test-tb-mfas-codeword: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,15,+TEST=mfas-codeword $(call kd_rand_init,15,kd_otne),$(BUILD)/tb/mfas_codeword.log)

test-tb-empty-slot: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,16,+TEST=empty-slot $(call kd_rand_init,16,kd_otne),$(BUILD)/tb/empty_slot.log)

test-tb-mfas-jump: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,17,+TEST=mfas-jump $(call kd_rand_init,17,kd_otne),$(BUILD)/tb/mfas_jump.log)

test-tb-sof: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,18,+TEST=sof +SOF_INDEX=5 $(call kd_rand_init,18,kd_otne),$(BUILD)/tb/sof.log)

test-tb-bringup: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,20,+TEST=bringup $(call kd_rand_init,20,kd_otne),$(BUILD)/tb/bringup.log)

test-tb-skew: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,21,+TEST=skew $(call kd_rand_init,21,kd_otne),$(BUILD)/tb/skew.log)

test-tb-lof-switch: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,22,+TEST=lof-switch $(call kd_rand_init,22,kd_otne),$(BUILD)/tb/lof_switch.log)

# a switch to a slot that is empty at the receiver, and a break inside frame 0
TESTS += test-tb-empty-slot test-tb-sof-tag

test-tb-sof-tag: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,19,+TEST=sof +SOF_INDEX=0 $(call kd_rand_init,19,kd_otne),$(BUILD)/tb/sof_tag.log)

# configuration after a datapath reset, security delay buffer errors, lane slips and skew excursions
TESTS += test-tb-sec-ecc test-tb-lane-slip test-tb-skew-excursion

# LOF comes about two frames before LOF_SET after a datapath reset with the line cut (known issue,
# see README)
TESTS_XFAIL += test-tb-dreset-config

test-tb-dreset-config: model-lib
	$(call kd_sim_xfail,dv/tb/tb.f,tb_otne,23,+TEST=dreset-config $(call kd_rand_init,23,kd_otne),$(BUILD)/tb/dreset_config.log)

test-tb-sec-ecc: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,24,+TEST=sec-ecc $(call kd_rand_init,24,kd_otne),$(BUILD)/tb/sec_ecc.log)

test-tb-lane-slip: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,25,+TEST=lane-slip $(call kd_rand_init,25,kd_otne),$(BUILD)/tb/lane_slip.log)

test-tb-skew-excursion: model-lib
	$(call kd_sim,dv/tb/tb.f,tb_otne,26,+TEST=skew-excursion $(call kd_rand_init,26,kd_otne),$(BUILD)/tb/skew_excursion.log)
