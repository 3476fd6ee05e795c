# Formal proofs and their assertion twins in the simulator

FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := secded sync_event mgt_cmd fenc sec_assoc ghs sec_tx

# kd_sby: proof folder, tasks (all when empty), log name. Passes only when sby exits 0 and every
# task it started printed a passing DONE line, so a task that never ran or stayed undecided fails.
define kd_sby
	@mkdir -p $(FORMAL_DIR)
	@echo "formal $(1) $(2) -> $(FORMAL_DIR)/$(3).log"
	@cd dv/formal/$(1) && sby -f --prefix $(CURDIR)/$(FORMAL_DIR)/$(1) $(1).sby $(2) \
	  > $(CURDIR)/$(FORMAL_DIR)/$(3).log 2>&1; \
	  rc=$$?; grep -h 'DONE' $(CURDIR)/$(FORMAL_DIR)/$(3).log; \
	  if [ $$rc -ne 0 ]; then echo "FAIL formal $(1): exit $$rc"; exit 1; fi; \
	  if ! grep -q 'DONE (PASS' $(CURDIR)/$(FORMAL_DIR)/$(3).log || \
	     grep 'DONE' $(CURDIR)/$(FORMAL_DIR)/$(3).log | grep -qv 'DONE (PASS'; then \
	    echo "FAIL formal $(1)"; exit 1; fi
endef

# kd_sby_finding: a proof kept for a known failure; reports, never fails
define kd_sby_finding
	@mkdir -p $(FORMAL_DIR)
	@cd dv/formal/$(1) && sby -f --prefix $(CURDIR)/$(FORMAL_DIR)/$(1) $(1).sby $(2) \
	  > $(CURDIR)/$(FORMAL_DIR)/$(3).log 2>&1; \
	  if grep -q 'DONE (FAIL' $(CURDIR)/$(FORMAL_DIR)/$(3).log; then echo "XFAIL formal $(1) $(2) (known finding, see README)"; \
	  elif grep -q 'DONE (PASS' $(CURDIR)/$(FORMAL_DIR)/$(3).log; then echo "XPASS formal $(1) $(2) (known finding, now proves)"; \
	  else echo "formal $(1) $(2) did not finish"; fi
endef

.PHONY: formal formal-findings $(addprefix formal-,$(FORMAL_PROOFS))
formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "all proofs passed: $(FORMAL_PROOFS)"

formal-secded:
	$(call kd_sby,secded,,secded)

formal-sync_event:
	$(call kd_sby,sync_event,prove resets cover,sync_event)

formal-mgt_cmd:
	$(call kd_sby,mgt_cmd,prove resets cover,mgt_cmd)

formal-fenc:
	$(call kd_sby,fenc,,fenc)

formal-sec_assoc:
	$(call kd_sby,sec_assoc,,sec_assoc)

formal-ghs:
	$(call kd_sby,ghs,prove cover,ghs)

formal-sec_tx:
	$(call kd_sby,sec_tx,,sec_tx)

formal-findings:
	$(call kd_sby_finding,mgt_cmd,short_reset,mgt_cmd_short_reset)
	$(call kd_sby_finding,mgt_cmd,short_reset_loss,mgt_cmd_short_reset_loss)
	$(call kd_sby_finding,sync_event,short_reset,sync_event_short_reset)
	$(call kd_sby_finding,ghs,short_gap,ghs_short_gap)

TESTS += test-formal-secded
test-formal-secded:
	$(call kd_sim,dv/formal/secded/tb_fv_secded.f,tb_fv_secded,1,,$(BUILD)/test/formal_secded.log)

TESTS += test-formal-sync-event
test-formal-sync-event:
	$(call kd_sim,dv/formal/sync_event/tb_fv_sync_event.f,tb_fv_sync_event,1,,$(BUILD)/test/formal_sync_event.log)
	$(call kd_sim,dv/formal/sync_event/tb_fv_sync_event.f,tb_fv_sync_event,2,+SRC_HALF_PS=1999 +DST_HALF_PS=1000 +DENSITY=5,$(BUILD)/test/formal_sync_event_fast_dst.log)
	$(call kd_sim,dv/formal/sync_event/tb_fv_sync_event.f,tb_fv_sync_event,3,+SRC_HALF_PS=1000 +DST_HALF_PS=1999 +DENSITY=90,$(BUILD)/test/formal_sync_event_slow_dst.log)
	$(call kd_sim,dv/formal/sync_event/tb_fv_sync_event.f,tb_fv_sync_event,4,+MID_RESETS,$(BUILD)/test/formal_sync_event_resets.log)

TESTS_XFAIL += test-formal-sync-event-short-reset
test-formal-sync-event-short-reset:
	$(call kd_sim_xfail,dv/formal/sync_event/tb_fv_sync_event.f,tb_fv_sync_event,5,+MID_RESETS +RESET_MIN_NS=4 +RESET_MAX_NS=8,$(BUILD)/test/formal_sync_event_short_reset.log)

TESTS += test-formal-mgt-cmd
test-formal-mgt-cmd:
	$(call kd_sim,dv/formal/mgt_cmd/tb_fv_mgt_cmd.f,tb_fv_mgt_cmd,1,,$(BUILD)/test/formal_mgt_cmd.log)
	$(call kd_sim,dv/formal/mgt_cmd/tb_fv_mgt_cmd.f,tb_fv_mgt_cmd,2,+MID_RESETS +CLK_HALF_PS=2003 +PCLK_HALF_PS=1177,$(BUILD)/test/formal_mgt_cmd_resets.log)

TESTS_XFAIL += test-formal-mgt-cmd-short-reset
test-formal-mgt-cmd-short-reset:
	$(call kd_sim_xfail,dv/formal/mgt_cmd/tb_fv_mgt_cmd.f,tb_fv_mgt_cmd,3,+MID_RESETS +RESET_MIN_NS=2 +RESET_MAX_NS=6,$(BUILD)/test/formal_mgt_cmd_short_reset.log)

TESTS += test-formal-fenc
test-formal-fenc:
	$(call kd_sim,dv/formal/fenc/tb_fv_fenc.f,tb_fv_fenc,1,,$(BUILD)/test/formal_fenc.log)
	$(call kd_sim,dv/formal/fenc/tb_fv_fenc.f,tb_fv_fenc,2,+DENSITY=100,$(BUILD)/test/formal_fenc_full_rate.log)

TESTS += test-formal-sec-assoc
test-formal-sec-assoc:
	$(call kd_sim,dv/formal/sec_assoc/tb_fv_sec_assoc.f,tb_fv_sec_assoc,1,,$(BUILD)/test/formal_sec_assoc.log)
	$(call kd_sim,dv/formal/sec_assoc/tb_fv_sec_assoc.f,tb_fv_sec_assoc,2,,$(BUILD)/test/formal_sec_assoc_seed2.log)

TESTS += test-formal-ghs
test-formal-ghs:
	$(call kd_sim,dv/formal/ghs/tb_fv_ghs.f,tb_fv_ghs,1,,$(BUILD)/test/formal_ghs.log)
	$(call kd_sim,dv/formal/ghs/tb_fv_ghs.f,tb_fv_ghs,2,+DENSITY=100,$(BUILD)/test/formal_ghs_full_rate.log)

TESTS += test-formal-sec-tx
test-formal-sec-tx:
	$(call kd_sim,dv/formal/sec_tx/tb_fv_sec_tx.f,tb_fv_sec_tx,1,,$(BUILD)/test/formal_sec_tx.log)
	$(call kd_sim,dv/formal/sec_tx/tb_fv_sec_tx.f,tb_fv_sec_tx,2,+DENSITY=100,$(BUILD)/test/formal_sec_tx_full_rate.log)

# Decoder schedule proof

.PHONY: formal-fdec
FORMAL_PROOFS += fdec
formal: formal-fdec

formal-fdec:
	$(call kd_sby,fdec,prove,fdec)

TESTS += test-formal-fdec
test-formal-fdec:
	$(call kd_sim,dv/formal/fdec/tb_fv_fdec.f,tb_fv_fdec,1,,$(BUILD)/test/formal_fdec.log)
	$(call kd_sim,dv/formal/fdec/tb_fv_fdec.f,tb_fv_fdec,2,+MID_RESETS +DENSITY=100,$(BUILD)/test/formal_fdec_resets.log)

# Deskew and reorder in five parts

.PHONY: formal-lrx_deskew formal-lrx_pointer formal-lrx_slot formal-lrx_word formal-lrx_transpose formal-lrx-cover
FORMAL_PROOFS += lrx_deskew lrx_pointer lrx_slot lrx_word lrx_transpose
formal: formal-lrx_deskew formal-lrx_pointer formal-lrx_slot formal-lrx_word formal-lrx_transpose

formal-lrx_deskew:
	$(call kd_sby,lrx_deskew,,lrx_deskew)

formal-lrx_pointer:
	$(call kd_sby,lrx,pointer,lrx_pointer)

formal-lrx_slot:
	$(call kd_sby,lrx,slot,lrx_slot)

formal-lrx_word:
	$(call kd_sby,lrx,word word_cover,lrx_word)

formal-lrx_transpose:
	$(call kd_sby,lrx_transpose,,lrx_transpose)

formal-lrx-cover:
	$(call kd_sby,lrx,whole_cover,lrx_cover)

# the lane receiver's own testbench with the deskew and reorder checker bound in, in runs that reach alignment
TESTS += test-formal-lrx
test-formal-lrx:
	$(call kd_sim,dv/formal/lrx/tb_fv_lrx.f,tb_lrx,1,+MODE=random +SEED=1 +VALID=82 $(call kd_rand_init,1,kd_lrx),$(BUILD)/test/formal_lrx.log)
	$(call kd_sim,dv/formal/lrx/tb_fv_lrx.f,tb_lrx,4,+MODE=limit +SEED=4 +VALID=100 $(call kd_rand_init,4,kd_lrx),$(BUILD)/test/formal_lrx_limit.log)
	$(call kd_sim,dv/formal/lrx/tb_fv_lrx.f,tb_lrx,11,+MODE=slip +SEED=11 +VALID=82 $(call kd_rand_init,11,kd_lrx),$(BUILD)/test/formal_lrx_slip.log)
	$(call kd_sim,dv/formal/lrx/tb_fv_lrx.f,tb_lrx,9,+MODE=cut +SEED=9 +VALID=82 $(call kd_rand_init,9,kd_lrx),$(BUILD)/test/formal_lrx_cut.log)

# RAM wrapper banks and write buffers

.PHONY: formal-ram
FORMAL_PROOFS += ram
formal: formal-ram

formal-ram:
	$(call kd_sby,ram,,ram)

TESTS += test-formal-ram
test-formal-ram:
	$(call kd_sim,dv/formal/ram/tb_fv_ram.f,tb_fv_ram,1,,$(BUILD)/test/formal_ram.log)
	$(call kd_sim,dv/formal/ram/tb_fv_ram.f,tb_fv_ram,2,+DENSITY=100,$(BUILD)/test/formal_ram_full.log)

# Trail trace sequencer: one access a cycle and no queued byte lost

.PHONY: formal-tti
FORMAL_PROOFS += tti
formal: formal-tti

formal-tti:
	$(call kd_sby,tti,,tti)

# Key-exchange channel: slot states and orders, sequence numbers and floor, job queue

.PHONY: formal-kex_slots formal-kex_keys formal-kex_queue
FORMAL_PROOFS += kex_slots kex_keys kex_queue
formal: formal-kex_slots formal-kex_keys formal-kex_queue

formal-kex_slots:
	$(call kd_sby,kex_slots,prove cover,kex_slots)

formal-kex_keys:
	$(call kd_sby,kex_keys,prove cover,kex_keys)

formal-kex_queue:
	$(call kd_sby,kex_queue,prove cover,kex_queue)

# the proofs' models with random choices, then the channel smoke bench with the same checkers bound in
TESTS += test-formal-kex-slots
test-formal-kex-slots: model-lib
	$(call kd_sim,dv/formal/kex_slots/tb_fv_kex_slots.f,tb_fv_kex_slots,1,,$(BUILD)/test/formal_kex_slots.log)
	$(call kd_sim,dv/formal/kex_slots/tb_fv_kex_slots.f,tb_fv_kex_slots,2,,$(BUILD)/test/formal_kex_slots_seed2.log)
	$(call kd_sim,dv/formal/kex_slots/smoke_kex_slots.f,tb_kex_smoke,1,+TEST=basic,$(BUILD)/test/formal_kex_slots_basic.log)
	$(call kd_sim,dv/formal/kex_slots/smoke_kex_slots.f,tb_kex_smoke,2,+TEST=zeroize,$(BUILD)/test/formal_kex_slots_zeroize.log)
	$(call kd_sim,dv/formal/kex_slots/smoke_kex_slots.f,tb_kex_smoke,3,+TEST=rxkey,$(BUILD)/test/formal_kex_slots_rxkey.log)
	$(call kd_sim,dv/formal/kex_slots/smoke_kex_slots.f,tb_kex_smoke,4,+TEST=linecut,$(BUILD)/test/formal_kex_slots_linecut.log)
	$(call kd_sim,dv/formal/kex_slots/smoke_kex_slots.f,tb_kex_smoke,5,+TEST=errors,$(BUILD)/test/formal_kex_slots_errors.log)
	$(call kd_sim,dv/formal/kex_slots/smoke_kex_slots.f,tb_kex_smoke,6,+TEST=overrun,$(BUILD)/test/formal_kex_slots_overrun.log)

TESTS += test-formal-kex-keys
test-formal-kex-keys: model-lib
	$(call kd_sim,dv/formal/kex_keys/tb_fv_kex_keys.f,tb_fv_kex_keys,1,,$(BUILD)/test/formal_kex_keys.log)
	$(call kd_sim,dv/formal/kex_keys/tb_fv_kex_keys.f,tb_fv_kex_keys,2,,$(BUILD)/test/formal_kex_keys_seed2.log)
	$(call kd_sim,dv/formal/kex_keys/smoke_kex_keys.f,tb_kex_smoke,1,+TEST=basic,$(BUILD)/test/formal_kex_keys_basic.log)
	$(call kd_sim,dv/formal/kex_keys/smoke_kex_keys.f,tb_kex_smoke,2,+TEST=replay,$(BUILD)/test/formal_kex_keys_replay.log)
	$(call kd_sim,dv/formal/kex_keys/smoke_kex_keys.f,tb_kex_smoke,3,+TEST=rxkey,$(BUILD)/test/formal_kex_keys_rxkey.log)
	$(call kd_sim,dv/formal/kex_keys/smoke_kex_keys.f,tb_kex_smoke,4,+TEST=zeroize,$(BUILD)/test/formal_kex_keys_zeroize.log)
	$(call kd_sim,dv/formal/kex_keys/smoke_kex_keys.f,tb_kex_smoke,5,+TEST=exhaust,$(BUILD)/test/formal_kex_keys_exhaust.log)

TESTS += test-formal-kex-queue
test-formal-kex-queue: model-lib
	$(call kd_sim,dv/formal/kex_queue/tb_fv_kex_queue.f,tb_fv_kex_queue,1,,$(BUILD)/test/formal_kex_queue.log)
	$(call kd_sim,dv/formal/kex_queue/tb_fv_kex_queue.f,tb_fv_kex_queue,2,,$(BUILD)/test/formal_kex_queue_seed2.log)
	$(call kd_sim,dv/formal/kex_queue/smoke_kex_queue.f,tb_kex_smoke,1,+TEST=basic,$(BUILD)/test/formal_kex_queue_basic.log)
	$(call kd_sim,dv/formal/kex_queue/smoke_kex_queue.f,tb_kex_smoke,2,+TEST=replay,$(BUILD)/test/formal_kex_queue_replay.log)
	$(call kd_sim,dv/formal/kex_queue/smoke_kex_queue.f,tb_kex_smoke,3,+TEST=rxkey,$(BUILD)/test/formal_kex_queue_rxkey.log)
	$(call kd_sim,dv/formal/kex_queue/smoke_kex_queue.f,tb_kex_smoke,4,+TEST=zeroize,$(BUILD)/test/formal_kex_queue_zeroize.log)
	$(call kd_sim,dv/formal/kex_queue/smoke_kex_queue.f,tb_kex_smoke,5,+TEST=exhaust,$(BUILD)/test/formal_kex_queue_exhaust.log)
