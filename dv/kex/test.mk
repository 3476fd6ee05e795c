# key-exchange channel unit runs: two channels back to back over a line the bench controls

KEX_UNIT_TESTS := lengths stream budget replay nofill rxkey zeroize seqtop ecc lenmis drops overrun \
                  refusals enables reset

TESTS += $(addprefix test-kex-unit-,$(KEX_UNIT_TESTS))

test-kex-unit: $(addprefix test-kex-unit-,$(KEX_UNIT_TESTS))

test-kex-unit-%: model-lib
	$(call kd_sim,dv/kex/tb_kex.f,tb_kex,1,+TEST=$* +SEED=1,$(BUILD)/kex_unit/$*.log)
