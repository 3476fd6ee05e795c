# kd_lrx unit tests, each run named mode.seed.valid-percent[.first-frame]
LRX_LOG := $(BUILD)/test/lrx
LRX_RUNS := random.1.82 random.2.82 random.3.100 limit.4.82 limit.5.100 beyond.6.82 beyond.7.100 \
	zero.8.82 cut.9.82 cut.10.100 slip.11.82 fas4.12.82 fas5.13.82 ecc.14.82 prbs.15.82 reset.16.82 cutsame.17.82 \
	random.18.82.210 cutsame.19.100.200 cutkeep.20.82 prov.21.82 prov.22.100 cutjoin.23.82 cutjoin.24.100 \
	slipback.25.82 slipback.26.100 slipfwd.27.82 slipfwd.28.100 excursion.29.82 jump.30.82 jump.31.100 \
	eccwait.32.82 wrap.33.100 settlemiss.34.100 settlemiss.35.100 slips.36.100 slips.37.82 slipsidle.38.100 \
	overflow.39.100 overflow.40.82

lrx_arg = $(word $(1),$(subst ., ,$(2)))

TESTS += test-lrx

.PHONY: test-lrx
test-lrx: $(addprefix test-lrx-,$(LRX_RUNS))

test-lrx-%:
	$(call kd_sim,dv/lrx/tb_lrx.f,tb_lrx,$(call lrx_arg,2,$*),+MODE=$(call lrx_arg,1,$*) +SEED=$(call lrx_arg,2,$*) +VALID=$(call lrx_arg,3,$*) \
	  $(call kd_rand_init,$(call lrx_arg,2,$*),kd_lrx) $(if $(call lrx_arg,4,$*),+START=$(call lrx_arg,4,$*) +FRAMES=12),$(LRX_LOG)/$*.log)

TESTS += test-lrx-pos

test-lrx-pos:
	$(call kd_sim,dv/lrx/tb_lrx_pos.f,tb_lrx_pos,1,,$(LRX_LOG)/pos.log)

# The runs that load the deskew buffers hardest, again on the macro form of the RAM wrapper. The
# overflow runs stay out, because they force a flag that the wrapper's own checker rejects.
LRX_MACRO_RUNS := limit.4.82 limit.5.100 slips.36.100 slips.37.82 slipsidle.38.100

TESTS += test-lrx-macro

.PHONY: test-lrx-macro
test-lrx-macro: $(addprefix test-lrx-macro-,$(LRX_MACRO_RUNS))

test-lrx-macro-%: model-lib
	$(call kd_sim,dv/ram/tb_lrx_macro.f,tb_lrx,$(call lrx_arg,2,$*),+MODE=$(call lrx_arg,1,$*) +SEED=$(call lrx_arg,2,$*) +VALID=$(call lrx_arg,3,$*) \
	  $(call kd_rand_init,$(call lrx_arg,2,$*),kd_lrx),$(LRX_LOG)/macro.$*.log)
