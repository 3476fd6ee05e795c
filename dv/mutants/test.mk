# mutation campaign, kept out of TESTS

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_OUT := $(abspath $(BUILD))/mutants
MUTANT_IDS := $(shell tail -n +2 $(MUTANT_TABLE) | cut -f1)
MUTANT_ROWS := $(shell awk -F'\t' 'NR > 1 { print $$1 ":" $$8 }' $(MUTANT_TABLE))
mutant_test = $(patsubst $(1):%,%,$(filter $(1):%,$(MUTANT_ROWS)))

# rows of the tests with the most runs first, so that no long row starts last
MUTANT_LONG_TESTS := test-lrx
MUTANT_FIRST := $(foreach id,$(MUTANT_IDS),$(if $(filter $(MUTANT_LONG_TESTS),$(call mutant_test,$(id))),$(id)))

.PHONY: mutants $(addprefix mutant-,$(MUTANT_IDS))

mutants: $(addprefix mutant-,$(MUTANT_FIRST) $(MUTANT_IDS))
	@MUTANT_BUILD=$(MUTANT_OUT) bash dv/mutants/run.sh --collect

# A row runs once its test has passed on the unchanged tree, because a kill means nothing when the
# test fails anyway. The row's own make joins the jobserver, so its test runs in parallel too.
# That test has built the model library, and each copy takes it instead of compiling its own.
define mutant_row
mutant-$(1): $(call mutant_test,$(1))
	+@MUTANT_BUILD=$(MUTANT_OUT) MUTANT_MODEL_LIB=$(abspath $(MODEL_LIB)).so bash dv/mutants/run.sh --one $(1)
endef
$(foreach id,$(MUTANT_IDS),$(eval $(call mutant_row,$(id))))

# Miter proofs of the channel slots rows, with the M52 environment checked in the smoke bench first
.PHONY: mutants-pair
mutants-pair: model-lib
	$(call kd_sim,dv/mutants/harness/smoke_pair_env.f,tb_kex_smoke,1,+TEST=basic,$(BUILD)/test/pair_env_basic.log)
	$(call kd_sim,dv/mutants/harness/smoke_pair_env.f,tb_kex_smoke,2,+TEST=zeroize,$(BUILD)/test/pair_env_zeroize.log)
	$(call kd_sim,dv/mutants/harness/smoke_pair_env.f,tb_kex_smoke,3,+TEST=rxkey,$(BUILD)/test/pair_env_rxkey.log)
	$(call kd_sim,dv/mutants/harness/smoke_pair_env.f,tb_kex_smoke,4,+TEST=linecut,$(BUILD)/test/pair_env_linecut.log)
	$(call kd_sim,dv/mutants/harness/smoke_pair_env.f,tb_kex_smoke,5,+TEST=errors,$(BUILD)/test/pair_env_errors.log)
	$(call kd_sim,dv/mutants/harness/smoke_pair_env.f,tb_kex_smoke,6,+TEST=overrun,$(BUILD)/test/pair_env_overrun.log)
	MUTANT_BUILD=$(MUTANT_OUT) bash dv/mutants/pair.sh M51
	MUTANT_BUILD=$(MUTANT_OUT) bash dv/mutants/pair.sh M52
