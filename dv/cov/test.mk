# Line and branch coverage of the RTL, from the unit and top-level testbenches built in Verilator

COV_BUILD := $(BUILD)/cov
COV_MIN := 90
# sources that must reach COV_MIN each, not only in the figure of their folder
COV_EACH := rtl/tcm/ rtl/tti/ rtl/common/kd_ram_1p.v rtl/kex/ rtl/mgt/kd_mgt_kex.v
COV_OPT ?= -O1
COV_TIMEOUT ?= 2400

# Coverage links a copy of the model of its own, so that its runs can go in a make of their own
# beside the tests, which build the other copy.
COV_MODEL := $(COV_BUILD)/model/libkdmodel

# Verilation and compilation are separate steps, so that every bench compiles under the
# jobserver of the make that runs coverage and make -j bounds all compile jobs together.
COV_VERILATE := verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
	--output-split 100000 --output-split-cfuncs 5000 -f dv/cov/verilator.f dv/cov/testbench.vlt \
	-LDFLAGS $(abspath $(COV_MODEL)).so -LDFLAGS -Wl,-rpath,$(abspath $(dir $(COV_MODEL)))

# testbenches: file list and top; tb is the top-level bench shared by every top-level run
COV_BENCHES := tb aes fdec fec_chain fenc frm frm_chain kex kex_eng lrx ltx ltx_lrx mgt ohp sec line_check tcm tti \
	tti_macro
cov_list_aes := dv/aes/tb_aes.f
cov_list_fenc := dv/fec/tb_fenc.f
cov_list_fdec := dv/fec/tb_fdec.f
cov_list_fec_chain := dv/fec/tb_fec_chain.f
cov_list_frm := dv/frm/tb_frm.f
cov_list_frm_chain := dv/frm/tb_frm_chain.f
cov_list_kex := dv/kex/tb_kex.f
cov_list_kex_eng := dv/kex_eng/tb_kex_eng.f
cov_list_lrx := dv/lrx/tb_lrx.f
cov_list_ltx := dv/ltx/tb_ltx.f
cov_list_ltx_lrx := dv/ltx/tb_ltx_lrx.f
cov_list_mgt := dv/mgt/tb_mgt.f
cov_list_ohp := dv/ohp/tb_ohp.f
cov_list_sec := dv/sec/tb_sec.f
cov_list_tcm := dv/tcm/tb_tcm.f
cov_list_tti := dv/tti/tb_tti.f
# the trail trace bench on the macro model, the only coverage run of the RAM tile module
cov_list_tti_macro := dv/tti/tb_tti_macro.f
cov_top_tti_macro := tb_tti
cov_list_tb := dv/tb/tb.f
cov_list_line_check := dv/tb/tb_line_check.f
cov_top = $(or $(cov_top_$(1)),$(if $(filter tb,$(1)),tb_otne,tb_$(1)))
cov_control_tb := dv/cov/top.vlt
cov_control_sec := dv/cov/sec.vlt
cov_control = $(or $(cov_control_$(1)),dv/cov/unit.vlt)

# The engine bench calls the OpenSSL reference through DPI, so it links a copy of that library
# beside the model's, in the folder the rpath names.
COV_KEX_REF := $(COV_BUILD)/model/libkdkexref
cov_libs_kex_eng := $(COV_KEX_REF).so
cov_flags_kex_eng := -LDFLAGS $(abspath $(COV_KEX_REF)).so

# Runs are named bench-tag. The unit runs repeat the seeds and plusargs of their simulator runs.
# The top-level runs are the tests of dv/tb/test.mk named in COV_TB_RUNS, with their seed and
# plusargs and, ahead of them, the plusargs that shorten them. README.rst says why these tests.
COV_UNIT_RUNS = $(filter-out $(COV_UNIT_SKIP),fdec-1 aes-1 aes-2 fenc-1 fdec-limit fec_chain-1 frm-scr \
	frm-txg frm-rx frm_chain-1 ltx-1 ltx_lrx-1 mgt-1 mgt-7 ohp-1 ohp-5 line_check-1 tcm-1 tcm-5 tcm-2 \
	$(addprefix lrx-,$(LRX_RUNS) $(COV_LRX_RUNS)) $(addprefix sec-,$(SEC_TESTS)) \
	$(addprefix tti-,$(TTI_TESTS)) tti-basic_frame408 tti_macro-inject kex_eng-1 \
	$(addprefix kex-,$(COV_KEX_RUNS)))

# Unit runs that reach no line, branch, cover point or bin that the other runs miss. The merge of
# all runs and the merge without these give the same report but for the hit counts (README.rst).
# A new run is in make coverage until it is measured the same way.
COV_UNIT_SKIP := aes-2 fdec-1 fec_chain-1 frm-rx frm-scr line_check-1 ltx_lrx-1 mgt-7 ohp-1 lrx-beyond.7.100 \
	lrx-cut.10.100 lrx-cut.9.82 lrx-cutjoin.23.82 lrx-cutjoin.24.100 lrx-cutkeep.20.82 \
	lrx-cutsame.17.82 lrx-cutsame.19.100.200 lrx-ecc.14.82 lrx-fas4.12.82 lrx-fas5.13.82 \
	lrx-limit.4.82 lrx-prov.21.82 lrx-prov.22.100 lrx-random.1.82 lrx-random.18.82.210 \
	lrx-random.2.82 lrx-random.3.100 lrx-reset.16.82 lrx-slip.11.82 lrx-slipback.25.82 \
	lrx-slipback.26.100 lrx-slipfwd.27.82 lrx-zero.8.82 sec-basic sec-break sec-break_tag \
	sec-ecc_both sec-ecc_rx sec-ecc_single sec-ecc_tx sec-empty_slot sec-fallback_late \
	sec-forge_hunt sec-forge_switch sec-forge_sync sec-full sec-hdr_flag sec-jump sec-loss \
	sec-nokey sec-overlap_switch sec-overlap_traffic sec-realign_end sec-reload sec-replay \
	sec-reset sec-rxload sec-rxload_phase sec-rxload_start sec-secure_on sec-short_gap \
	sec-stale_slot sec-switch tcm-1 tti-accept tti-basic tti-basic_frame408 tti-window
COV_TB_RUNS := campaign zeroize

# A lane cut late in the receiver's count of 240 frames, so that the relock measures lane ages
# across its wrap. Only the top-level bring-up reached that point before.
COV_LRX_RUNS := cut.36.82
cov_args_lrx-cut.36.82 := +MODE=cut +SEED=36 +VALID=82 +CUT_FRAME=238

# The key-exchange runs that together reach every point that all runs of test-kex-unit reach
# (README.rst). The others add no line, branch or cover point.
COV_KEX_RUNS := corners refusals drops overrun replay enables seqtop ecc nofill zeroize.2 rxkey

COV_RUNS = $(addprefix tb-,$(COV_TB_RUNS)) $(COV_UNIT_RUNS)
COV_DATS = $(addprefix $(COV_BUILD)/dat/,$(addsuffix .dat,$(COV_RUNS)))

# Make starts a job only when it meets the target in its walk over the goals, and it waits for a
# free job slot before it walks on. The longest chains, the top-level and decoder benches with every
# run of theirs, therefore go into a make of their own whenever coverage is a goal, or their
# compiles would wait behind every unit bench, proof and test that the walk meets first. The top
# Makefile starts that make ahead of the tests. It walks nothing else, so it starts each run as
# soon as its bench is built.
COV_APART := $(filter coverage,$(MAKECMDGOALS))
COV_FIRST_BENCHES := tb fdec
COV_FIRST_DATS = $(foreach run,$(COV_RUNS),$(if $(filter $(COV_FIRST_BENCHES),$(call \
	cov_bench,$(run))),$(COV_BUILD)/dat/$(run).dat))

# runs that fail for a listed known issue: reported on every make coverage, kept out of the figure
COV_XFAIL :=

cov_bench = $(firstword $(subst -, ,$(1)))
cov_tag = $(patsubst $(call cov_bench,$(1))-%,%,$(1))

cov_seed_frm-scr := 1
cov_seed_frm-txg := 2
cov_seed_frm-rx := 3
cov_seed = $(or $(cov_seed_$(1)),$(cov_seed_by_bench))
cov_seed_by_bench = $(if $(filter tb,$(call cov_bench,$(1))),$(tb_seed_$(call cov_tag,$(1))),$(if \
	$(filter lrx,$(call cov_bench,$(1))),$(call lrx_arg,2,$(call cov_tag,$(1))),$(if \
	$(filter kex,$(call cov_bench,$(1))),$(call kex_seed,$(call cov_tag,$(1))),$(if \
	$(filter sec line_check tti tti_macro,$(call cov_bench,$(1))),1,$(call cov_tag,$(1))))))

cov_args_frm-scr := +SEED=1 +PART=scr
cov_args_frm-txg := +SEED=2 +PART=txg
cov_args_frm-rx := +SEED=3 +PART=rx
cov_seed_tti-basic_frame408 := 2
cov_args_tti-basic_frame408 := +TEST=basic +PERIOD=408
# key-exchange runs are named test.seed as in dv/kex/test.mk, seed 1 when the name has none
kex_seed = $(or $(word 2,$(subst ., ,$(1))),1)
cov_args_kex = +TEST=$(word 1,$(subst ., ,$(1))) +SEED=$(call kex_seed,$(1))
cov_args_lrx = +MODE=$(call lrx_arg,1,$(1)) +SEED=$(call lrx_arg,2,$(1)) +VALID=$(call lrx_arg,3,$(1)) \
	$(if $(call lrx_arg,4,$(1)),+START=$(call lrx_arg,4,$(1)) +FRAMES=12)
cov_args = $(or $(cov_args_$(1)),$(call cov_args_by_bench,$(call cov_bench,$(1)),$(call cov_tag,$(1))))
cov_args_by_bench = $(if $(filter tb,$(1)),$(tb_cov_args_$(2)) $(tb_args_$(2)),$(if \
	$(filter lrx,$(1)),$(call cov_args_lrx,$(2)),$(if $(filter kex,$(1)),$(call cov_args_kex,$(2)),$(if \
	$(filter sec tti tti_macro,$(1)),+TEST=$(2),$(if $(filter $(COV_SEEDED),$(1)),+SEED=$(2))))))
COV_SEEDED := aes frm_chain ltx ltx_lrx mgt ohp tcm

# Every register and every testbench variable without an initializer starts from a random value
# drawn from the run's seed, as the simulator runs start the design. The output is line-buffered,
# so the log of a run cut off by COV_TIMEOUT shows how far it got.
cov_run = stdbuf -oL $(1) +verilator+rand+reset+2 +verilator+seed+$(call cov_seed,$(2)) $(call cov_args,$(2))

.PHONY: coverage coverage-units coverage-build FORCE
.SECONDEXPANSION:
.PRECIOUS: $(COV_BUILD)/obj/%/sim $(COV_BUILD)/obj/%/verilated

coverage-build: $(addprefix $(COV_BUILD)/obj/,$(addsuffix /sim,$(COV_BENCHES)))

# A bench is rebuilt when one of the files Verilator read for it changes, as its dependency file
# lists them, or when its commands change, which a stamp of them shows.
-include $(wildcard $(COV_BUILD)/dep/*.d)

cov_build_command = $(COV_VERILATE) $(call cov_control,$(1)) $(cov_flags_$(1)) -f $(cov_list_$(1)) --top-module $(call cov_top,$(1)) $(COV_OPT)

FORCE:

# A stamp holds the command that made a bench or run. It is compared while make reads the
# prerequisites and written only after the step passed, so no bench waits a pass of the walk for a
# stamp job and a step that stopped half way runs again.
cov_same = $(and $(findstring @@$(1)@@,@@$(2)@@),$(findstring @@$(2)@@,@@$(1)@@))
cov_stale = $(if $(call cov_same,$(file <$(1)),$(2)),,FORCE)
cov_stamp = mkdir -p $(dir $(1)) && printf '%s\n' '$(2)' > $(1)

# Verilator's runtime library is the same for every bench, so it is compiled once, for an empty
# bench with the same options, and copied into each bench ahead of its compile. A bench whose
# runtime settings differ from the empty bench's compiles its own.
COV_RUNTIME := $(COV_BUILD)/runtime
cov_runtime_settings = grep -E '^VM_(C11|COVERAGE|SC|TIMING|TRACE[A-Z_]*|VPI) ' $(1)/*_classes.mk

$(COV_RUNTIME)/done: dv/cov/compile.mk dv/cov/kd_cov_runtime.sv \
	$$(call cov_stale,$(COV_BUILD)/command/runtime,$$(COV_VERILATE))
	@rm -rf $(@D)
	@mkdir -p $(@D) $(COV_BUILD)/log
	@$(COV_VERILATE) dv/cov/kd_cov_runtime.sv --top-module kd_cov_runtime -Mdir $(@D) \
	  > $(COV_BUILD)/log/build_runtime.log 2>&1 || { echo "FAIL coverage runtime"; exit 1; }
	@$(MAKE) --no-print-directory -C $(@D) -f Vkd_cov_runtime.mk -f $(CURDIR)/dv/cov/compile.mk \
	  cov_runtime >> $(COV_BUILD)/log/build_runtime.log 2>&1 || { echo "FAIL coverage runtime"; exit 1; }
	@$(call cov_runtime_settings,$(@D)) > $(@D)/settings
	@$(call cov_stamp,$(COV_BUILD)/command/runtime,$(COV_VERILATE))
	@touch $@

# Both makes may build the model copy, so it is written under another name and renamed.
$(COV_MODEL).so: $(MODEL_SRC) $(MODEL_DIR)/kd_model_dpi.c $(MODEL_DIR)/kd_model_fixed.c $(MODEL_HDR)
	@mkdir -p $(@D)
	@$(CC) $(MODEL_CFLAGS) -shared -o $@.$$$$ $(MODEL_SRC) $(MODEL_DIR)/kd_model_dpi.c \
	  $(MODEL_DIR)/kd_model_fixed.c -lcrypto && mv $@.$$$$ $@

$(COV_KEX_REF).so: dv/kex_eng/kd_kex_ref.c
	@mkdir -p $(@D)
	@$(CC) $(MODEL_CFLAGS) -shared -o $@.$$$$ $< -lcrypto && mv $@.$$$$ $@

# Verilation needs nothing that another job makes, so it starts the first time the walk meets it.
$(COV_BUILD)/obj/%/verilated: $$(call cov_stale,$(COV_BUILD)/command/$$*,$$(call cov_build_command,$$*))
	@rm -rf $(@D) $(COV_BUILD)/dep/$*.d
	@mkdir -p $(COV_BUILD)/log $(COV_BUILD)/dep $(@D)
	@echo "verilate $*"
	@start=$$(date +%s); $(COV_VERILATE) $(call cov_control,$*) $(cov_flags_$*) -f $(cov_list_$*) dv/cov/kd_cov_points.sv --top-module $(call cov_top,$*) \
	  -Mdir $(@D) -o sim > $(COV_BUILD)/log/build_$*.log 2>&1 || { grep -m 10 '%Error' $(COV_BUILD)/log/build_$*.log; \
	  echo "FAIL coverage build $*"; exit 1; }; \
	  echo "verilated in $$(( $$(date +%s) - start )) s" >> $(COV_BUILD)/log/build_$*.log
	@sed 's/^[^:]*: *//' $(@D)/V$(call cov_top,$*)__ver.d | tr ' ' '\n' | grep . | sort -u > $(@D)/inputs
	@{ echo "$@: $$(tr '\n' ' ' < $(@D)/inputs)"; sed 's/$$/:/' $(@D)/inputs; } > $(COV_BUILD)/dep/$*.d
	@$(call cov_stamp,$(COV_BUILD)/command/$*,$(call cov_build_command,$*))
	@touch $@

# The first benches take the shared runtime only if it is there when they compile, because only
# the other make builds it. The objects go first, because their own rules do not see a change of
# compile.mk.
$(COV_BUILD)/obj/%/sim: $(COV_BUILD)/obj/%/verilated dv/cov/compile.mk \
	$$(if $$(filter $(COV_FIRST_BENCHES),$$*),,$(COV_RUNTIME)/done) | $(COV_MODEL).so $$(cov_libs_$$*)
	@rm -f $(@D)/*.o $(@D)/*.gch $@
	@echo "compile $*"
	@test -f $(COV_RUNTIME)/done && $(call cov_runtime_settings,$(@D)) | cmp -s - $(COV_RUNTIME)/settings && \
	  cp $(COV_RUNTIME)/verilated*.o $(@D)/ || echo "compile $* with its own runtime"
	@start=$$(date +%s); $(MAKE) --no-print-directory -C $(@D) -f V$(call cov_top,$*).mk \
	  -f $(CURDIR)/dv/cov/compile.mk OPT_FAST=$(COV_OPT) sim >> $(COV_BUILD)/log/build_$*.log 2>&1 || \
	  { grep -m 10 -i 'error' $(COV_BUILD)/log/build_$*.log; echo "FAIL coverage build $*"; exit 1; }; \
	  echo "compiled in $$(( $$(date +%s) - start )) s" >> $(COV_BUILD)/log/build_$*.log

# A run passes as in make test, by exit code 0 and a KD-PASS line, within COV_TIMEOUT seconds. It
# is repeated when its bench or the model is rebuilt, or when its command changes.
$(COV_BUILD)/dat/%.dat: $(COV_BUILD)/obj/$$(call cov_bench,$$*)/sim $(COV_MODEL).so $$(cov_libs_$$(call cov_bench,$$*)) \
	$$(call cov_stale,$(COV_BUILD)/run/$$*,$$(call cov_run,$$(call cov_bench,$$*),$$*))
	@mkdir -p $(@D) $(COV_BUILD)/log
	@echo "coverage run $*"
	@start=$$(date +%s); timeout $(COV_TIMEOUT) $(call cov_run,$<,$*) +verilator+coverage+file+$@.part \
	  > $(COV_BUILD)/log/$*.log 2>&1; rc=$$?; \
	  echo "ran in $$(( $$(date +%s) - start )) s, exit $$rc" >> $(COV_BUILD)/log/$*.log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^KD-PASS' $(COV_BUILD)/log/$*.log; then \
	    tail -n 5 $(COV_BUILD)/log/$*.log; echo "FAIL coverage run $* (exit $$rc)"; exit 1; fi
	@$(call cov_stamp,$(COV_BUILD)/run/$*,$(call cov_run,$(call cov_bench,$*),$*))
	@mv $@.part $@

$(COV_BUILD)/xfail/%: $(COV_BUILD)/obj/$$(call cov_bench,$$*)/sim
	@mkdir -p $(COV_BUILD)/log
	@timeout $(COV_TIMEOUT) $(call cov_run,$<,$*) > $(COV_BUILD)/log/$*.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^KD-PASS' $(COV_BUILD)/log/$*.log; then \
	    echo "XPASS coverage run $* (listed as a known issue, now passes)"; \
	  else echo "XFAIL coverage run $* (known issue, see README)"; fi

# cov_merge: output folder, coverage files
define cov_merge
	@mkdir -p $(1)
	@verilator_coverage --write $(1)/merged.dat $(2)
	@rm -rf $(1)/annotated
	@verilator_coverage --annotate $(1)/annotated --annotate-min 1 $(1)/merged.dat > /dev/null
	@$(PYTHON) dv/cov/cov_report.py --exclude dv/cov/exclude.txt --testplan dv/cov/testplan.rst \
	  --points dv/cov/kd_cov_points.sv --min $(COV_MIN) $(addprefix --each ,$(COV_EACH)) --missed $(1)/missed.txt \
	  $(1)/merged.dat > $(1)/report.txt; rc=$$?; cat $(1)/report.txt; exit $$rc
endef

.PHONY: coverage-runs
coverage-runs:
	+@$(MAKE) --no-print-directory $(COV_FIRST_DATS)

coverage: $(if $(COV_APART),coverage-runs $$(filter-out $$(COV_FIRST_DATS),$$(COV_DATS)),$$(COV_DATS)) \
	$$(addprefix $(COV_BUILD)/xfail/,$$(COV_XFAIL))
	$(call cov_merge,$(COV_BUILD),$(COV_DATS))

# the unit runs alone, for a quick reading while the top-level bench is built; never a sign-off
coverage-units: $$(addprefix $(COV_BUILD)/dat/,$$(addsuffix .dat,$$(COV_UNIT_RUNS)))
	$(call cov_merge,$(COV_BUILD)/units,$(filter %.dat,$^))
