# association testbench: transmit into receive, with model engines and with kd_aes and kd_ghs

SEC_TESTS := basic full switch rxload rxload_phase secure_on forge_hunt limit_hunt hdr_flag ctr_carry forge_sync forge_switch replay dup nokey empty_slot stale_slot zeroize zeroize_loss \
             break break_tag loss reload reset inj_tag rxload_start \
             fallback_early fallback_late jump withdraw_sent withdraw_take ecc_single ecc_tx ecc_rx ecc_both ecc_sideband realign_end \
             short_gap overlap_idle overlap_traffic overlap_switch

# both controllers start from random register values
SEC_RAND := $(call kd_rand_init,1,kd_sec_tx) --two-state-module kd_sec_rx

TESTS += $(addprefix test-sec-,$(SEC_TESTS)) $(addprefix test-sec-real-,$(SEC_TESTS))

test-sec-real-%: model-lib
	$(call kd_sim,dv/sec/tb_sec_real.f,tb_sec,1,+TEST=$* $(SEC_RAND),$(BUILD)/sec/real_$*.log)

test-sec-%: model-lib
	$(call kd_sim,dv/sec/tb_sec.f,tb_sec,1,+TEST=$* $(SEC_RAND),$(BUILD)/sec/$*.log)

# key table order and transmit slot drain, with the real engines only
SEC_KEY_TESTS := table_order drain_load

TESTS += $(addprefix test-sec-real-,$(SEC_KEY_TESTS))
