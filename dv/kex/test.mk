# key-exchange channel unit runs: two channels back to back over a line the bench controls

KEX_UNIT_TESTS := lengths stream budget replay nofill rxkey zeroize seqtop ecc lenmis drops overrun \
                  refusals enables reset fillmeet prefetch chaos zeroecc corners

# the runs with random lengths and timing again on other seeds
KEX_UNIT_SEEDED := lengths.2 lengths.3 stream.2 stream.3 replay.2 rxkey.2 zeroize.2 lenmis.3 prefetch.2 \
                   chaos.2 chaos.3

TESTS += $(addprefix test-kex-unit-,$(KEX_UNIT_TESTS) $(KEX_UNIT_SEEDED))

test-kex-unit: $(addprefix test-kex-unit-,$(KEX_UNIT_TESTS) $(KEX_UNIT_SEEDED))

test-kex-unit-%: model-lib
	$(call kd_sim,dv/kex/tb_kex.f,tb_kex,$(or $(word 2,$(subst ., ,$*)),1),+TEST=$(word 1,$(subst ., ,$*)) +SEED=$(or $(word 2,$(subst ., ,$*)),1),$(BUILD)/kex_unit/$*.log)
