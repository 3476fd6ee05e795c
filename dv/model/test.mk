# model self-test, DPI smoke test and the Python cross-checks

TESTS += test-model test-model-dpi test-model-py

MODEL_VECTORS := $(BUILD)/model/vectors
PY_VENV := $(BUILD)/venv

test-model: $(MODEL_TEST)
	@mkdir -p $(MODEL_VECTORS)
	@$(MODEL_TEST) --vectors $(MODEL_VECTORS) > $(BUILD)/model/self_test.log 2>&1; rc=$$?; \
	  tail -n 5 $(BUILD)/model/self_test.log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^KD-PASS' $(BUILD)/model/self_test.log; then \
	    echo "FAIL model self-test"; exit 1; fi

test-model-dpi: model-lib
	$(call kd_sim,dv/model/tb_model_dpi.f,tb_model_dpi,1,,$(BUILD)/model/dpi.log)

# The only step that needs the network. The environment gets no pip of its own, because the
# caller's pip can install into it, and no byte code is compiled for modules the checks never load.
$(PY_VENV)/.installed: dv/py/requirements.txt
	rm -rf $(PY_VENV)
	$(PYTHON) -m venv --without-pip $(PY_VENV)
	$(PYTHON) -m pip --python $(PY_VENV)/bin/python install --quiet --no-compile -r dv/py/requirements.txt
	touch $@

test-model-py: test-model $(PY_VENV)/.installed
	@$(PY_VENV)/bin/python dv/py/kd_crosscheck.py $(MODEL_VECTORS) > $(BUILD)/model/crosscheck.log 2>&1; \
	  rc=$$?; tail -n 8 $(BUILD)/model/crosscheck.log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^KD-PASS' $(BUILD)/model/crosscheck.log; then \
	    echo "FAIL python cross-checks"; exit 1; fi
