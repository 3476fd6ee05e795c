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

.PHONY: all lint test elab model clean model-lib
all: lint elab test

-include dv/model/model.mk
include $(wildcard dv/*/test.mk)

lint:
	verilator --lint-only -Wall rtl/lint/waivers.vlt -F rtl/kd_otne.f --top-module $(TOP)
	slang --quiet -F rtl/kd_otne.f --top $(TOP)

elab:
	cd rtl && $(call SYN_LINT,$(TOP),kd_otne.f)

test: $(TESTS) $(TESTS_XFAIL)
	@echo "all tests passed: $(TESTS)"

clean:
	rm -rf $(BUILD)
