# FEC encoder and decoder tests

TESTS += test-fec-tables test-fenc test-fdec test-fdec-limit test-fec-chain

test-fenc: model-lib
	$(call kd_sim,dv/fec/tb_fenc.f,tb_fenc,1,,$(BUILD)/fec/fenc.log)

test-fdec: model-lib
	$(call kd_sim,dv/fec/tb_fdec.f,tb_fdec,1,,$(BUILD)/fec/fdec.log)

# codewords with exactly 8 and 9 symbol errors, also a coverage run with the same seed and part
test-fdec-limit: model-lib
	$(call kd_sim,dv/fec/tb_fdec.f,tb_fdec,1,+PART=limit,$(BUILD)/fec/fdec_limit.log)

cov_seed_fdec-limit := 1
cov_args_fdec-limit := +PART=limit

test-fec-chain: model-lib
	$(call kd_sim,dv/fec/tb_fec_chain.f,tb_fec_chain,1,,$(BUILD)/fec/chain.log)

# the committed GF table must be what its generator writes
test-fec-tables:
	@$(PYTHON) rtl/include/kd_fec_gen.py | diff -q - rtl/include/kd_fec.vh >/dev/null || \
	  { echo "FAIL rtl/include/kd_fec.vh differs from kd_fec_gen.py output"; exit 1; }
	@echo "kd_fec.vh matches its generator"
