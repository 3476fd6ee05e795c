# RAM wrapper: both forms against a testbench memory, the buffer rule, and the RAM users on the macro model

TESTS += test-ram test-ram-occupancy test-ram-lrx test-ram-fdec test-ram-sec test-ram-otne

test-ram:
	$(call kd_sim,dv/ram/tb_ram.f,tb_ram,1,,$(BUILD)/ram/ram.log)

# every sequence of six valid, idle and slip events from both distance parities
test-ram-occupancy:
	@mkdir -p $(BUILD)/ram
	@$(PYTHON) dv/ram/occupancy.py 6 > $(BUILD)/ram/occupancy.log 2>&1; rc=$$?; cat $(BUILD)/ram/occupancy.log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^KD-PASS' $(BUILD)/ram/occupancy.log; then echo "FAIL occupancy"; exit 1; fi

test-ram-lrx: model-lib
	$(call kd_sim,dv/ram/tb_lrx_macro.f,tb_lrx,3,+MODE=random +SEED=3 +VALID=100 $(call kd_rand_init,3,kd_lrx),$(BUILD)/ram/lrx.log)

test-ram-fdec: model-lib
	$(call kd_sim,dv/ram/tb_fdec_macro.f,tb_fdec,1,,$(BUILD)/ram/fdec.log)

test-ram-sec: model-lib
	$(call kd_sim,dv/ram/tb_sec_macro.f,tb_sec,1,+TEST=ecc_single $(SEC_RAND),$(BUILD)/ram/sec_single.log)
	$(call kd_sim,dv/ram/tb_sec_macro.f,tb_sec,1,+TEST=ecc_both $(SEC_RAND),$(BUILD)/ram/sec_both.log)
	$(call kd_sim,dv/ram/tb_sec_macro.f,tb_sec,1,+TEST=ecc_sideband $(SEC_RAND),$(BUILD)/ram/sec_sideband.log)

test-ram-otne: model-lib
	$(call kd_sim,dv/ram/tb_otne_macro.f,tb_otne,2,+TEST=clean $(call tb_start,ram-otne,2),$(BUILD)/ram/otne.log)
