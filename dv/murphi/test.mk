# protocol models: make model, outside the test suite

MURPHI_DIR := dv/murphi
MURPHI_OUT := $(BUILD)/murphi
MURPHI_MODELS := kd_assoc_msg kd_assoc_pipe kd_kex_msg

# checker threads, 0 for every hardware thread
MURPHI_THREADS ?= 0

# The channel model ends when the far end runs out of sequence numbers, which the checker would
# report as a deadlock, so its progress is checked by liveness properties instead.
MURPHI_FLAGS_kd_kex_msg := --deadlock-detection off

.PHONY: $(addprefix murphi-,$(MURPHI_MODELS))

model: $(addprefix murphi-,$(MURPHI_MODELS))

# The checker leaves a trace in its log and exits non-zero on any violation.
$(addprefix murphi-,$(MURPHI_MODELS)): murphi-%: $(MURPHI_DIR)/%.m
	@mkdir -p $(MURPHI_OUT)
	rumur $< --threads $(MURPHI_THREADS) $(MURPHI_FLAGS_$*) --output $(MURPHI_OUT)/$*.c
	$(CC) -O2 -mcx16 -o $(MURPHI_OUT)/$* $(MURPHI_OUT)/$*.c -lpthread
	@$(MURPHI_OUT)/$* > $(MURPHI_OUT)/$*.log 2>&1; rc=$$?; \
	  grep -A2 'error trace for' $(MURPHI_OUT)/$*.log; grep 'not hit' $(MURPHI_OUT)/$*.log; \
	  grep 'rules fired in' $(MURPHI_OUT)/$*.log; \
	  if [ $$rc -ne 0 ]; then echo "FAIL $*: see $(MURPHI_OUT)/$*.log"; exit 1; fi; echo "PASS $*"
