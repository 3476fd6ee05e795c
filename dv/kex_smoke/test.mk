# channel loopback smoke runs: messages, replay, overrun, exhaustion, zeroize, errors, enable off,
# receive key load, gap and line cut

KEX_SMOKE_TESTS := basic replay overrun exhaust zeroize errors txoff rxkey gap linecut

TESTS += test-kex-smoke

test-kex-smoke: $(addprefix test-kex-smoke-,$(KEX_SMOKE_TESTS)) test-kex-smoke-basic-100mhz test-kex-smoke-macro test-kex-elab

test-kex-smoke-%: model-lib
	$(call kd_sim,dv/kex_smoke/tb_kex_smoke.f,tb_kex_smoke,1,+TEST=$*,$(BUILD)/kex_smoke/$*.log)

# The default word period of 29 cycles is the frame period at the 25 MHz bound. This run has the
# 117 cycles of 100 MHz.
test-kex-smoke-basic-100mhz: model-lib
	$(call kd_sim,dv/kex_smoke/tb_kex_smoke.f,tb_kex_smoke,2,+TEST=basic +PERIOD=117,$(BUILD)/kex_smoke/basic_100mhz.log)

# the slot RAMs on the macro model
test-kex-smoke-macro: model-lib
	$(call kd_sim,dv/kex_smoke/tb_kex_smoke_macro.f,tb_kex_smoke,3,+TEST=errors,$(BUILD)/kex_smoke/errors_macro.log)

# the channel alone through synthesis lint: no latch, loop, undriven or multiply driven net
test-kex-elab:
	@mkdir -p $(BUILD)/kex
	@$(call SYN_LINT,kd_kex,dv/kex_smoke/kex_elab.f) > $(BUILD)/kex/elab.log 2>&1 || { cat $(BUILD)/kex/elab.log; echo "FAIL synthesis lint kd_kex"; exit 1; }
	@echo "synthesis lint of kd_kex passed -> $(BUILD)/kex/elab.log"
