# Kildare-OTNE build and test targets

TOP := kd_otne
BUILD ?= build
export BUILD

include tools/tools.mk
include tools/syn.mk
include tools/pnr.mk

MODEL_LIB := $(BUILD)/model/libkdmodel
PYTHON ?= python3

TESTS :=
TESTS_XFAIL :=
TESTS_FIRST :=

.PHONY: all lint test elab model clean model-lib
all: lint elab test

# every RTL source, so files added later are checked too
RTL_SOURCES := $(sort $(shell find rtl -name '*.v' -o -name '*.sv'))

-include dv/model/model.mk
include $(wildcard dv/*/test.mk)

# Verilator runs its optimizing passes under --lint-only as well, and they take most of its time.
# Without them it reported every planted warning that the optimized run did, and also a loop and a
# second driver in dead logic that the optimized run had removed first (README.rst).
LINT_VERILATOR_FLAGS := -O0

# The formatter's verify mode exits 0 on a missing file or a syntax error,
# so any message on stderr counts as a failure as well.
lint:
	@test -n "$(RTL_SOURCES)" || { echo "FAIL format: no RTL sources found"; exit 1; }
	@bad=0; for f in $(RTL_SOURCES); do \
	  msg=$$(verible-verilog-format --verify "$$f" 2>&1 >/dev/null); rc=$$?; \
	  if [ $$rc -ne 0 ] || [ -n "$$msg" ]; then echo "FAIL format: $$f: $${msg:-exit $$rc}"; bad=1; fi; \
	done; exit $$bad
	verilator --lint-only -Wall $(LINT_VERILATOR_FLAGS) -F rtl/kd_otne.f --top-module $(TOP)
	verilator --lint-only -Wall $(LINT_VERILATOR_FLAGS) -F rtl/kd_otne.f -F rtl/kd_otne_sva.f --top-module $(TOP)
	slang --quiet -F rtl/kd_otne.f --top $(TOP)
	slang --quiet -F rtl/kd_otne.f -F rtl/kd_otne_sva.f --top $(TOP)

elab:
	cd rtl && $(call SYN_LINT,$(TOP),kd_otne.f)

# Make starts prerequisites in the order given, so the long runs go first and the short ones fill
# the cores at the end. With coverage among the goals, its runs start first (dv/cov/test.mk), then
# the top-level tests (TESTS_FIRST, dv/tb/test.mk).
test: $(if $(COV_APART),coverage-runs) $(TESTS_FIRST) $(TESTS) $(TESTS_XFAIL)
	@echo "all tests passed: $(TESTS)"

clean:
	rm -rf $(BUILD)
