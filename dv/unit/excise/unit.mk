# Narrowband excision

EXCISE_SIM = $(SIM_RUN) -I rtl/include -f rtl/excise.f rtl/common/bw_square.v \
	rtl/excise/bw_excise_checker.sv rtl/excise/bw_excise_budget_checker.sv \
	dv/unit/excise/bw_excise_model_pkg.sv \
	dv/unit/excise/tb_bw_excise.sv --top tb_bw_excise

EXCISE_TESTS := test-excise-reduced test-excise-full test-excise-2k

UNIT_TESTS += test-excise
.PHONY: test-excise $(EXCISE_TESTS)
test-excise: $(EXCISE_TESTS)

# Reduced build, N = 1,024
test-excise-reduced:
	$(call run_test,excise_reduced,$(EXCISE_SIM) -G LANES=4 -G LOG2N_MAX=10 -G LOG2N=10 -G SEED=1 --seed 1 $(call SIM_RANDOM_INIT,bw_excise,1))

# Shipped build, N = 4,096
test-excise-full:
	$(call run_test,excise_full,$(EXCISE_SIM) -G LANES=16 -G LOG2N_MAX=12 -G LOG2N=12 -G SEED=2 --seed 2 $(call SIM_RANDOM_INIT,bw_excise,2))

# Full widths at N = 2,048 on four lanes
test-excise-2k:
	$(call run_test,excise_2k,$(EXCISE_SIM) -G LANES=4 -G LOG2N_MAX=12 -G LOG2N=11 -G SEED=3 --seed 3 $(call SIM_RANDOM_INIT,bw_excise,3))

COV_TESTS += excise_reduced
COV_SOURCES_excise_reduced := -I rtl/include -f rtl/excise.f rtl/common/bw_square.v \
	rtl/excise/bw_excise_checker.sv rtl/excise/bw_excise_budget_checker.sv \
	dv/unit/excise/bw_excise_model_pkg.sv dv/unit/excise/tb_bw_excise.sv --top tb_bw_excise \
	-G LANES=4 -G LOG2N_MAX=10 -G LOG2N=10 -G SEED=1
COV_SEED_excise_reduced := 1
