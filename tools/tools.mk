# Commands of the simulator, synthesis and equivalence tools.
# Everything outside tools/ calls these through the variables and
# functions defined here.

SIM := poppy
SYN := gatesyn
EQ := eqcheck
PNR := laypnr

SIM_FLAGS := --error-exit 1

# Job count of the calling make, from its -jN (a bare -j counts as many), or SIM_JOBS set by the
# caller. Under several jobs every run takes one simulation and one build thread, because the
# cores are better spent on other runs. A run alone keeps the simulator's default, all cores.
SIM_JOBS ?= $(patsubst -j%,%,$(or $(lastword $(filter -j%,$(MAKEFLAGS))),-j1))

# kd_sim_share: thread arguments for a run with the given extra arguments, which may set their own
kd_sim_share = $(if $(filter 1,$(SIM_JOBS)),,--build-threads 1 $(if $(findstring --threads,$(1)),,--threads 1))

# kd_sim: file list, top, seed, extra arguments, log file.
# Passes only when the simulator exits 0 and the testbench printed its
# KD-PASS line, so a run that stops early never counts.
define kd_sim
	@mkdir -p $(dir $(5))
	@echo "sim $(2) seed $(3) -> $(5)"
	@$(SIM) sim $(SIM_FLAGS) $(call kd_sim_share,$(4)) -f $(1) --top $(2) --seed $(3) -sv_lib $(MODEL_LIB) $(4) > $(5) 2>&1; \
	  rc=$$?; tail -n 15 $(5); \
	  if [ $$rc -ne 0 ]; then echo "FAIL $(2): simulator exit $$rc"; exit 1; fi; \
	  if ! grep -q '^KD-PASS' $(5); then echo "FAIL $(2): no KD-PASS line"; exit 1; fi
endef

# kd_sim_xfail: the same run for a listed known issue; reports, never fails
define kd_sim_xfail
	@mkdir -p $(dir $(5))
	@$(SIM) sim $(SIM_FLAGS) $(call kd_sim_share,$(4)) -f $(1) --top $(2) --seed $(3) -sv_lib $(MODEL_LIB) $(4) > $(5) 2>&1; \
	  rc=$$?; if [ $$rc -eq 0 ] && grep -q '^KD-PASS' $(5); then echo "XPASS $(2) (listed as a known issue, now passes)"; \
	  else echo "XFAIL $(2) (known issue, see README)"; fi
endef

# synthesis lint: no latch, loop, undriven or multiply driven net
SYN_LINT = $(SYN) lint --top $(1) --rules chip --no-latches -f $(2)

# kd_rand_init: extra simulator arguments that start every register of the named module tree from a
# random two-state value drawn from the seed, in place of X
kd_rand_init = --two-state=random:$(1) --two-state-module $(2)

# Gate-level runs start from X with the cell models' timing left out, and
# the testbench's unscaled delays are read as picoseconds.
SIM_GL_FLAGS := -nospecify --timescale 1ps/1ps

# kd_sim_threads: extra simulator arguments for a run on several threads
kd_sim_threads = --threads $(1)

# kd_define and kd_param: a macro definition and a top-level parameter value on the command line
kd_define = +define+$(1)
kd_param = -G $(1)=$(2)

# kd_elab: file list, top, extra arguments, log file. Elaboration alone must pass.
define kd_elab
	@mkdir -p $(dir $(4))
	@echo "elab $(2) $(3) -> $(4)"
	@$(SIM) elab -f $(1) --top $(2) $(3) > $(4) 2>&1 || \
	  { tail -n 5 $(4); echo "FAIL elab $(2) $(3): refused"; exit 1; }
endef

# kd_elab_refused: the same, but elaboration must fail, and the log must name the module of the
# check under test (the fifth argument), so that a failure for another reason never counts
define kd_elab_refused
	@mkdir -p $(dir $(4))
	@echo "elab $(2) $(3), refusal by $(5) expected -> $(4)"
	@if $(SIM) elab -f $(1) --top $(2) $(3) > $(4) 2>&1; then \
	  echo "FAIL elab $(2) $(3): elaborated"; exit 1; fi; \
	  if ! grep -q '$(5)' $(4); then tail -n 5 $(4); echo "FAIL elab $(2) $(3): refused, not by $(5)"; exit 1; fi
endef

# kd_sim_refused: file list, top, seed, extra arguments, log file, check. The run must fail, and
# the log must name the check under test, so that a failure for another reason never counts.
define kd_sim_refused
	@mkdir -p $(dir $(5))
	@echo "sim $(2) seed $(3), failure by $(6) expected -> $(5)"
	@if $(SIM) sim $(SIM_FLAGS) $(call kd_sim_share,$(4)) -f $(1) --top $(2) --seed $(3) -sv_lib $(MODEL_LIB) $(4) > $(5) 2>&1; then \
	  tail -n 5 $(5); echo "FAIL $(2): the run passed"; exit 1; fi; \
	  if ! grep -q '$(6)' $(5); then tail -n 5 $(5); echo "FAIL $(2): failed, not by $(6)"; exit 1; fi
endef
