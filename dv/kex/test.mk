# key-exchange channel: two units back to back over a line the bench controls

KEX_TESTS := lengths stream budget replay nofill rxkey zeroize seqtop ecc lenmis drops overrun \
             refusals enables reset

TESTS += $(addprefix test-kex-,$(KEX_TESTS))

test-kex: $(addprefix test-kex-,$(KEX_TESTS))

test-kex-%: model-lib
	$(call kd_sim,dv/kex/tb_kex.f,tb_kex,1,+TEST=$* +SEED=1,$(BUILD)/kex/$*.log)
