# key-exchange engine bench against OpenSSL, and its checker's refusal of a repeated sequence number

TESTS += test-kex-eng test-kex-eng-repeat

KEX_ENG_REF := $(BUILD)/kex_eng/libkdkexref

$(KEX_ENG_REF).so: dv/kex_eng/kd_kex_ref.c
	@mkdir -p $(dir $@)
	$(CC) $(MODEL_CFLAGS) -shared -o $@ $< -lcrypto

test-kex-eng: model-lib $(KEX_ENG_REF).so
	$(call kd_sim,dv/kex_eng/tb_kex_eng.f,tb_kex_eng,1,-sv_lib $(KEX_ENG_REF),$(BUILD)/test/kex_eng.log)

test-kex-eng-repeat: model-lib $(KEX_ENG_REF).so
	$(call kd_sim_refused,dv/kex_eng/tb_kex_eng.f,tb_kex_eng,1,-sv_lib $(KEX_ENG_REF) +KD_REPEAT_SEQ,$(BUILD)/test/kex_eng_repeat.log,a_tx_seq_rises)
