# Register block

CSR_SIM = $(SIM_RUN) -f rtl/csr.f \
	rtl/zc/bw_zc_recip.v rtl/csr/bw_csr_axil_checker.sv rtl/csr/bw_csr_commit_checker.sv \
	dv/unit/csr/tb_bw_csr.sv --top tb_bw_csr

CSR_TESTS := test-csr-reduced test-csr-full

UNIT_TESTS += test-csr
.PHONY: test-csr $(CSR_TESTS)
test-csr: $(CSR_TESTS)

# Reduced build from a random start state
test-csr-reduced:
	$(call run_test,csr_reduced,$(CSR_SIM) -G LANES=4 -G SLOTS=4 -G LOG2N_MAX=10 --seed 1 $(call SIM_RANDOM_INIT,bw_csr,1))

# Shipped build
test-csr-full:
	$(call run_test,csr_full,$(CSR_SIM) -G LANES=16 -G SLOTS=16 -G LOG2N_MAX=12 --seed 2 $(call SIM_RANDOM_INIT,bw_csr,2))

COV_TESTS += csr_reduced
COV_SOURCES_csr_reduced := -f rtl/csr.f \
	rtl/zc/bw_zc_recip.v rtl/csr/bw_csr_axil_checker.sv rtl/csr/bw_csr_commit_checker.sv \
	dv/unit/csr/tb_bw_csr.sv --top tb_bw_csr -G LANES=4 -G SLOTS=4 -G LOG2N_MAX=10
COV_SEED_csr_reduced := 1
